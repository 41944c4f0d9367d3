Etamine-QCS formal proofs
=========================

The control half of the block is proved with SymbiYosys, following the method of
"End-to-End Formal using Abstractions to Maximize Coverage" (sections "End-to-End
Checkers", "PRM Checkers" and "Abstractions to overcome complexity"). Each proof
puts a unit or a small sub-assembly beside a synthesizable checker that watches
only the unit's ports. The checker holds a small reference model that counts
transactions in and out (windows against results and drops, armed waits against
outcomes, pushes against deliveries), interface rules that pair each open with
its close as start and end of packet are paired, and the handshake rules of the
AXI4-Lite and AXI4-Stream ports. The wide datapath is cut to free symbolic values
at the unit boundaries, so that the proofs converge on the control logic.

Running the proofs
------------------

``make formal`` runs every ``formal/*.sby`` through ``formal/run.py``, two at a
time unless you set ``FORMAL_JOBS``, and CI runs it with one job per core. The
runner takes each verdict from the ``status`` file that SymbiYosys writes, so an
error, a time-out (420 s for each proof) or an undecided proof fails the target
like a counterexample. Proofs listed in ``formal/known_failures.txt`` may end in
FAIL, each with its reason, and are reported as known failures. You can run a
subset with ``python3 formal/run.py --filter REGEX``.

The work folders are in ``build/formal/<proof>``, with the counterexample or
cover traces as VCD files in ``engine_0``. The table of the last run is in
``build/formal/summary.txt``. The deep bounded proofs use ABC's ``bmc3``, which
was several times faster than the SMT engines on them. On a design with
memories its counterexample cannot be turned into a trace, so SymbiYosys ends
such a run in ERROR rather than FAIL (the target fails either way). For a trace,
run the same ``.sby`` with ``smtbmc yices`` at the failing depth.

Writing properties
------------------

The units are read with ``read_slang --ignore-assertions``, because their own
assertion sections use implications that Yosys does not take, and the checkers
are read in a second ``read_slang`` call. A checker therefore sees only the
ports of the unit. Every property is a clocked ``assert property`` of one
expression, with the previous cycle held in the checker's own registers, and is
also legal concurrent SVA for the simulator. Assumptions on the inputs sit in
the harnesses and in ``ifdef FORMAL`` blocks of the checkers. Each harness
starts the trace in reset.

Where a proof holds an input that a simulation changes, the checker keeps both
models. ``etq_arm_rules`` computes the expected decision from the held table
under ``ifdef FORMAL``, and in the other branch a simulation model computes
the same check signals from the table's recent values, so that every property
is written once. A simulation model may use queues, and it steps its state
with blocking assignments and hands its result to the properties through a
register, so it reports one cycle late.

A unit that is sized by parameters is elaborated alone with ``-G`` in its own
``read_slang`` call, and the harness instantiates it without an override.

Checkers in simulation
----------------------

``rtl/etq_common.f`` reads ``formal/etq_sim.f``, which binds six checkers into
the units of every top-level test inside ``ifndef SYNTHESIS``. They run as
concurrent assertions. The simulator reports a failing one as an error and
exits with a failing status, which fails the run in ``dv/run_tests.py`` even
where the cocotb test itself goes on and passes. Both builds bind the same
checkers.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Runs in simulation
   * - ``etq_axil_rules``
     - ``etq_regs_axi``
     - The AXI4-Lite rules. The manager rules that the proof assumes are
       asserted on the testbench, and the response rules are added in
       implication form.
   * - ``etq_run_rules``
     - ``etq_timebase``
     - The whole reference timebase, with the pre-roll.
   * - ``etq_window_rules``
     - every ``etq_boxcar``
     - The reference window control, pairing, close flags, ``o_overlap``,
       close tags and sequence numbers. The command contract that the proof
       assumes (starts only while running, outside the stop cycle and
       ``CMD_LEAD`` words ahead) is asserted on the sequencer.
   * - ``etq_stream_rules``
     - ``etq_result_stream``
     - The AXI4-Stream rules, one record or one drop per result, the held
       count and the drain. The record order is left out with
       ``CHECK_ORDER = 0``, because it counts sequence numbers from reset and
       every run numbers its windows from zero.
   * - ``etq_arm_rules``
     - ``etq_branch``
     - The reference arms and the outcome of every armed wait at its hand-off
       cycle, taken, not taken or timed out, the TIMEOUT event, each start
       with its waveform on sample 0 and each collision. The wait contract
       that the proof assumes is asserted. Outside the proof the table is not
       held, so the checker keeps every value that each entry held at the
       unit's table port from the cycle after the satisfying word's ADC word
       up to the hand-off cycle. A commit in that span may or may not be seen,
       so the checker accepts a winner and actions that some choice of old and
       new entries gives, and requires what every choice gives. It reports
       one cycle after the hand-off.
   * - ``etq_queue_sim_rules``
     - ``etq_sequencer``
     - A reference for each queue, written for simulation alone, that keeps
       every accepted push in its own list. Each delivery must be a pushed
       instruction of its kind with its fields, on its own word or late on
       ``W + 15`` with LATE in the same cycle, and every older instruction
       that it passes must be for a later word, an illegal opcode or a second
       command of its kind. Nothing is delivered after a WAIT_BRANCH until its
       outcome, an outcome comes only for a delivered wait, and a taken one
       discards the next ``skip`` instructions, pushed or not. STOP empties
       the list and any skip still owed, and CLEAR makes the listed
       instructions optional. Every drop raises ILLEGAL, and a settled queue has
       raised no other. The oldest instruction must be delivered by its own
       word, or late once it has been the oldest for eight cycles, eight
       cycles after its push and after the last outcome. The proof's
       ``etq_queue_rules`` needs pushes that carry their own push number and
       stays in the proof.

To confirm that the bound checkers are live, each was once given a false
property on a copy of the worktree, and the tests ``top_preroll_small`` and
``top_windows_short_small`` (``a_preroll``, ``a_close``) and
``top_chain_small`` (``a_record_tone``) failed on them with assertion errors.
The arm rules and the queue reference were tried against faults planted in the
RTL of a copy of the worktree (never in the product), each with the test
``top_chain_small``, and each fault ended the test with an assertion error of
the checker. The collision and LATE faults were also run on Verilator
(``dv/run_tests.py --sim verilator``), which stopped at the same assertion in
the same cycle.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Assertion
   * - The branch unit never raises a collision
     - ``a_collision`` of ``etq_arm_rules``, in the collision test
   * - A drive queue fetches its next instruction one place too far
     - ``a_queue_delivered`` of ``etq_queue_sim_rules``, a PLAY of drive
       queue 1 never delivered (the queue's own target assertion also fired)
   * - The queues never raise LATE
     - ``a_queue_late`` of ``etq_queue_sim_rules``, at the late instruction
       of the feedback latency test

A fourth fault made the branch unit decide on a copy of the table 40 cycles
old (``top_windows_load_small``) and 300 cycles old
(``top_feedback_random_small``), and neither test saw it, because neither
commits a table entry near a decision. ``test_table_commit.commit_sweep``
now does. With the table 40 cycles old it fails on its own check, on the DAC
and branch scoreboards and on ``a_outcome_kind`` and ``a_start`` of the arm
rules, and with the table 15 cycles old on ``a_start`` and the scoreboards.
A table one cycle old is not caught, and the specification allows it.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and sizes
     - Properties
     - Mode and depth
   * - ``regs_axi``
     - ``etq_regs_axi``, register bank answers free
     - AXI4-Lite rules: nothing offered in the cycle after reset, BVALID and
       RVALID held until taken with BRESP, RRESP and RDATA stable, one write
       and one read at a time, exactly one bank act and one response per
       request, writes two cycles apart, address and data passed unchanged.
       Each response is SLVERR exactly when the bank answered with an error
       or, for a deferred request, a refusal
     - prove (PDR), unbounded
   * - ``result_stream``
     - ``etq_result_stream``, two tones
     - AXI4-Stream rules: TVALID held until TREADY, TDATA and TKEEP stable
       while held, TVALID exactly when a slot is filled, whole-slot TKEEP,
       empty slots zero. Accounting: exactly one record or one drop per
       result, a drop only for a result that arrived, at most the 16 staged
       records plus the offered transfer held, records of a tone in window
       order with no gap except a counted drop, and each record's payload
       the one it arrived with
     - bmc, depth 14
   * - ``result_stream_cover``
     - as above
     - Reached: a drop after 16 staged records (step 20), a record taken
       after a stall, a record taken in the cycle in which another arrives
     - cover, depth 22
   * - ``timebase_drain``
     - ``etq_timebase``
     - Reference timebase: RUNNING, the stop cycle, exactly 64 drain cycles,
       IDLE, START_HELD and the start pulse match the reference for any
       START and STOP sequence. Words count by one through the run and the
       drain and read zero while idle
     - prove (PDR), unbounded
   * - ``timebase_preroll``
     - ``etq_timebase``
     - As above, and the first running cycle reads ``W = -16``, and the
       pre-roll flag is high in exactly the first 16 running cycles, up to
       and including a stop cycle that falls inside them
     - prove (PDR), unbounded
   * - ``timebase_cover``
     - ``etq_timebase``
     - Reached: the end of a drain into idle, and a held START that starts
       the next run
     - cover, depth 72
   * - ``branch``
     - ``etq_timebase`` and ``etq_branch``, one tone, two drive channels and
       eight live table entries
     - Reference arms and decision model: an outcome exactly at the hand-off
       cycle (close word plus 20, or deadline plus 20), none otherwise, taken
       exactly when an entry in range matches the vector after the close
       word, timeout exactly when the deadline passes unsatisfied, feedback
       starts only for taken arms, on sample 0 with the winning entry's
       waveform, the lower arm winning a channel and a collision counted, and
       every armed wait resolved by its deadline plus the hand-off
     - bmc, depth 40
   * - ``branch_cover``
     - as above
     - Reached for each arm: taken, not taken and timed-out outcomes, and a
       collision
     - cover, depth 40
   * - ``queues``
     - ``etq_timebase`` and ``etq_sequencer`` with one tone queue and one
       drive queue, each on the RAM model below
     - Reference counts per queue: commands delivered in push order, one bus
       per cycle, none lost, repeated or skipped except by the ``skip`` count
       of a taken WAIT_BRANCH or by STOP, no ILLEGAL, every command delivered
       ``CMD_LEAD`` words ahead while running and never in the stop cycle,
       pushed instructions equal to LEVEL plus at most nine pending, and
       nothing delivered while a wait is owed. The window starts of one word
       arrive together on the start bus, one per sample, in push order by
       sample. A command on time carries its own word, and a window start
       sits on its own sample (checked for the first eight pushes of a queue,
       which is more than a trace of this depth can push)
     - bmc, depth 13
   * - ``boxcar``
     - ``etq_timebase`` and ``etq_boxcar``, one tone
     - Window pairing: every open is closed before the next one opens and
       nothing closes unopened, the closes of each word fall exactly on the
       samples of the reference window control (length, truncation by the
       next start, ABORTED at the stop word) with the TRUNCATED and ABORTED
       flags, ``o_overlap`` marks exactly the truncated closes in cycle
       ``W + 1``, each entry of ``o_close`` carries its close word, its offset
       and zero state and leakage in cycle ``W + 8``, and sequence numbers run
       in window order from START
     - bmc, depth 30
   * - ``tone_results``
     - ``etq_tone_results`` with its ``etq_close_buffer``, both
       discriminators cut
     - Every close that enters gives exactly one record, records leave in
       window order with the flags and I and Q they entered with, and none
       stays behind once the closes stop. The fixed result is the word's last
       close, once, and the record of a word's last close carries the fixed
       result's state and leakage
     - bmc, depth 16
   * - ``tone_results_cover``
     - as above
     - Reached: a backlog of ten closes, and the record of a watched last
       close
     - cover, depth 14

Abstractions
------------

.. list-table::
   :header-rows: 1

   * - Cut
     - Where
     - Kept intact
   * - Readout results are free symbolic inputs, one per tone: state,
       leakage, flags, I and Q, and any close offset. The close word is tied
       to the arrival cycle (``RESULT_LATENCY``) and was a running word after
       the pre-roll. NCO, mixer, boxcar and the result paths are absent
     - ``branch``
     - Word compare, arms, result vector, table match, range pick, start
       resolve and the hold line
   * - The branch table is one symbolic table for the whole trace, with the
       entries from 8 on disabled so that the first-match search converges at
       the hand-off depth. Commits are not modelled
     - ``branch``
     - Every field of entries 0 to 7, and the arms' full entry ranges
   * - One tone only, as in the earlier two-lane proof, where two tones had
       not passed the first outcome frame (38) after five minutes
     - ``branch``
     -
   * - Wait commands are free within their contract: only while running, not
       in the stop cycle, ``CMD_LEAD`` words ahead, and one per channel until
       its outcome. A wait for a pre-roll word is allowed
     - ``branch``
     -
   * - Products from the mixer are free symbolic inputs. The start bus is
       free within its contract (only while running, not in the stop cycle,
       ``CMD_LEAD`` words ahead), so starts for pre-roll words are allowed
     - ``boxcar``
     - Window control, edge masks, accumulators and the result pipeline
   * - Closes at the result paths are free within the boxcar's contract:
       close word ``W - 8``, entry ``k`` at offset ``k``, numbered in window
       order, and at most ``k + 9`` closes in any ``k`` consecutive words.
       Their low I and Q bits and flags are a function of their sequence
       number. The run start is held low, so numbers never restart
     - ``tone_results``
     - Last-close pick, close buffer, marker line, decision queue and record
       register
   * - Both discriminators are replaced by ``etq_discriminator_cut.sv``,
       which has the same five stages and passes every field through. Its
       state and leakage bits are two bits of the settings, which are free in
       every cycle, and each path registers its own copy in another cycle, so
       the two paths decide freely and independently
     - ``tone_results``
     -
   * - Results at the stream are free, one per tone, numbered in window
       order, and their low I and Q bits and flags are a function of their
       sequence number, so that a mix of two records shows. The upper I and Q
       bits are free and not compared
     - ``result_stream``
     - Staging, transfer slots and drop logic
   * - Outcomes at the drive queue are free within their contract: only
       after the wait command was delivered and before a STOP, and never both
       taken and timed out. Every WAIT_BRANCH carries one symbolic skip count
     - ``queues``
     - Queues, RAMs, head buffers, pending list, dispatch
   * - Pushes carry their push number in ``arg[31:16]``, and a WINDOW also in
       its length, ``arg[15:0]``. They use legal opcodes of their queue, rise
       in word within a queue except that WINDOWs share a word on rising
       samples, are never back to back, never in the stop cycle and never to a
       full queue, and CLEAR is never written
     - ``queues``
     -
   * - The queue RAM wrapper is replaced by ``etq_ram_1r1w_model.sv``, which
       keeps the first 16 entries and answers any other address with free
       data. A trace of the proof's depth pushes fewer than 16 instructions,
       so the free data is never read as an instruction
     - ``queues``
     - Both RAM ports with their one-cycle read and old data on a
       same-address write
   * - Register bank answers (error, defer, done, refusal, read data) are free
     - ``regs_axi``
     - The whole AXI4-Lite front end

A free value must come from a harness input. An undriven net in a cut module
is read by Yosys as ``x``, and every reader of an ``x`` gets its own free
value, so two readers of one net can disagree. The first discriminator cut
showed this as a false counterexample, and the cut now takes its free bits
from the settings port.

Results
-------

.. list-table:: Last run of ``make formal FORMAL_JOBS=2`` (two proofs at a time, on a shared machine)
   :header-rows: 1

   * - Proof
     - Result
     - Seconds
   * - ``regs_axi``
     - PASS
     - 1
   * - ``result_stream``
     - PASS
     - 195
   * - ``result_stream_cover``
     - PASS
     - 5
   * - ``timebase_drain``
     - PASS
     - 111
   * - ``timebase_preroll``
     - PASS
     - 117
   * - ``timebase_cover``
     - PASS
     - 6
   * - ``branch``
     - PASS
     - 230
   * - ``branch_cover``
     - PASS
     - 229
   * - ``queues``
     - PASS
     - 207
   * - ``boxcar``
     - PASS
     - 141
   * - ``tone_results``
     - PASS
     - 98
   * - ``tone_results_cover``
     - PASS
     - 14

The whole run took 11 minutes 18 seconds of wall time, measured around ``make
formal FORMAL_JOBS=2`` while other jobs loaded the machine (a load average of
8 to 13). CI runs one proof per core, so its wall time cannot be less than the
longest proof, ``branch`` at 230 s here. In a run of ``.ci/run`` on a clean
clone with eight proofs at a time, while a layout run took four of the eight
cores, every proof passed and ``queues`` took longest, 340 s against its
420 s time-out. The wall time of that step was not recorded. In the next
run, at commit 71ea513 and with nothing else on the machine, ``queues`` took
236 s and ``branch`` 212 s. Before these changes it took 3 minutes 55
seconds, with ``queues`` longest at 235 s.

``result_stream`` is bounded at 14 steps instead of 12 and ``tone_results`` at
16 instead of 14. Tried alone, ``result_stream`` at 18 steps and
``tone_results`` at 20 did not finish within the 420 s time-out. ``tone_results`` reached step 16 after
202 s of that run, so a deeper bound would leave no margin. The branch proof
now keeps eight table entries live instead of two. Alone it took 176 s (four
entries) and 225 s (eight entries), and ``branch_cover`` 197 s and 249 s, so
eight entries cost about as much as two did under a similar load. ``queues``
stays at 13 steps, because the fourteenth step was too slow for the time-out,
and ``boxcar`` at 30 steps, after a run at 34 steps took 373 s while other
proofs shared the machine. The planted faults of both proofs were found at
steps 27 and 12, inside these depths.

Reaching the checks
-------------------

A bounded proof says nothing about behaviour that its depth cannot reach, so
the cover proofs show that the interesting cases happen inside the depth. For
``boxcar`` and ``queues`` a cover run did not finish within the time budget, so
each proof was run by hand on a copy of its unit with one planted fault (never
in the product), and the fault was found. Their checkers carry cover statements
for such a run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Found
   * - ``regs_axi``
     - BVALID falls without BREADY
     - ``a_bvalid_held`` and three more
   * - ``result_stream``
     - the newer record kept when only one cell is free
     - ``a_record_order``, step 7
   * - ``result_stream``
     - the two lanes ordered by the higher offset first
     - ``a_record_order``, step 4
   * - ``timebase_drain``
     - a drain of 63 cycles
     - ``a_drain`` and four more, step 68
   * - ``boxcar``
     - an open window not cut by a start on its own last sample
     - frame 27
   * - ``queues``
     - the skip continuation placed one instruction too far
     - frame 12, after a taken WAIT_BRANCH
   * - ``queues``
     - a WINDOW from the pending list placed on the neighbouring sample
     - ``a_own_sample``, step 7
   * - ``boxcar``
     - a window open at the end of a word not cut by a start on sample 0 of
       the next word
     - frame 19, by ``bmc3``, whose witness map names ``a_overlap`` for the
       failing output (no trace, because of the memories)
   * - ``tone_results``
     - the record of a word's last close keeps the serial decision
     - ``a_marker_bits``, step 11

The planted faults of the first six rows were run on the earlier units, before
the pre-roll, the start bus and the one-lane result paths, and were not run
again. The last three were run on the current units and harnesses. ``tone_results_cover`` reaches a backlog of ten closes (step 4) and the
record of a watched last close (step 11).

Known failures
--------------

No proof fails on the current design, so ``formal/known_failures.txt`` lists
none. ``timebase_preroll`` passes since the timebase has its pre-roll.

What is not proved
------------------

* Liveness beyond the stated bounds, such as a push that is eventually
  delivered. The bounded proofs hold only to their depth.
* At the result paths, that no close stays behind. A backlog of ten closes
  needs about 20 cycles to drain, beyond the depth of 16, so a close lost at
  the end of a trace is not seen. Loss before a later record shows as a gap in
  the order.
* At the result stream, drops and a full staging. A drop needs 17 stalled
  records, so it is reached by the cover run at depth 22, but the accounting
  and order are proved only to depth 14, which cannot fill the staging.
* CLEAR, illegal opcodes, duplicate commands and late instructions at the
  queues, and instructions of other kinds than WINDOW that share a word. The
  simulation reference ``etq_queue_sim_rules`` checks them in the top-level
  tests, where a CLEAR leaves the listed instructions unchecked.
* Table commits during a decision, and table entries from 8 on. Commits are
  checked in simulation only, by ``etq_arm_rules``.
* Two tones at the branch unit, and a tone mask with more than one tone.
* A new run at the result paths, and the discriminators themselves.
* The whole register file (``etq_regs``), the pulse player and the top level.

After a change of these units
-----------------------------

Each proof must be run again when its unit changes, and each harness follows
its unit's ports.
