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

A unit that is sized by parameters is elaborated alone with ``-G`` in its own
``read_slang`` call, and the harness instantiates it without an override.

Checkers in simulation
----------------------

``rtl/etq_common.f`` reads ``formal/etq_sim.f``, which binds ``etq_axil_rules``
into every ``etq_regs_axi`` inside ``ifndef SYNTHESIS``, so the AXI4-Lite rules
run as concurrent assertions in every top-level test. Outside ``FORMAL`` the
manager rules that the proof assumes are asserted on the testbench, and the
checker adds implication forms of the response rules. The other checkers are not
bound yet. Their properties are written in the same one-expression form and
are legal concurrent SVA, but their assumptions (one symbolic table, numbered
results, tagged pushes) hold only in the proofs, so they need a simulation
mode before they can be bound.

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
       request, writes two cycles apart, address and data passed unchanged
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
     - bmc, depth 10
   * - ``result_stream_cover``
     - as above
     - Reached: a drop, a record taken after a stall, two results of a tone
       in one cycle
     - cover, depth 10
   * - ``timebase_drain``
     - ``etq_timebase``
     - Reference timebase: RUNNING, the stop cycle, exactly 64 drain cycles,
       IDLE, START_HELD and the start pulse match the reference for any
       START and STOP sequence. Words count by one through the run and the
       drain and read zero while idle
     - prove (PDR), unbounded
   * - ``timebase_preroll``
     - ``etq_timebase``
     - As above, and the first running cycle reads ``W = -16``
     - prove (PDR), unbounded
   * - ``timebase_cover``
     - ``etq_timebase``
     - Reached: the end of a drain into idle, and a held START that starts
       the next run
     - cover, depth 72
   * - ``branch``
     - ``etq_timebase`` and ``etq_branch``, one tone and two drive channels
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
     - Reference counts per queue: commands delivered in push order, one per
       cycle, none lost, repeated or skipped except by the ``skip`` count of
       a taken WAIT_BRANCH or by STOP, no ILLEGAL, every command delivered
       ``CMD_LEAD`` words ahead while running and never in the stop cycle,
       pushed instructions equal to LEVEL plus at most nine pending, and
       nothing delivered while a wait is owed
     - bmc, depth 14
   * - ``boxcar``
     - ``etq_timebase`` and ``etq_boxcar``, one tone
     - Window pairing: every open is closed before the next one opens and
       nothing closes unopened, the closes of each word fall exactly on the
       samples of the reference window control (length, truncation by the
       next start, ABORTED at the stop word), with the TRUNCATED and ABORTED
       flags, each result in its close word plus ``BOXCAR_LATENCY``, and
       sequence numbers in window order from START
     - bmc, depth 34

Abstractions
------------

.. list-table::
   :header-rows: 1

   * - Cut
     - Where
     - Kept intact
   * - Readout results are free symbolic inputs: state, leakage, flags, I and
       Q, and any close offset. Only the close word is tied to the arrival
       cycle (``RESULT_LATENCY``), and two lanes of a tone in one cycle have
       different offsets. NCO, mixer, boxcar and discriminators are absent
     - ``branch``
     - Word compare, arms, result vector, table match, range pick, start
       resolve and the hold line
   * - The branch table is one symbolic table for the whole trace, with the
       entries from 2 on disabled so that the first-match search converges at
       the hand-off depth. Commits are not modelled
     - ``branch``
     - Every field of entries 0 and 1, and the arms' full entry ranges
   * - One tone only. With two tones the proof had not passed the first
       outcome frame (38) after five minutes
     - ``branch``
     - Both lanes of the tone
   * - Wait commands are free within their contract: only while running, not
       in the stop cycle, ``CMD_LEAD`` words ahead, and one per channel until
       its outcome
     - ``branch``
     -
   * - Products from the mixer are free symbolic inputs
     - ``boxcar``
     - Window control, edge masks, accumulators and the result pipeline
   * - Results at the stream are free, numbered in window order per tone, and
       their low I and Q bits and flags are a function of their sequence
       number, so that a mix of two records shows. The upper I and Q bits are
       free and not compared
     - ``result_stream``
     - Staging, transfer slots and drop logic
   * - Outcomes at the drive queue are free within their contract: only
       after the wait command was delivered and before a STOP, and never both
       taken and timed out. Every WAIT_BRANCH carries one symbolic skip count
     - ``queues``
     - Queues, RAMs, head buffers, pending list, dispatch
   * - Pushes carry their push number in ``arg[31:16]``, use legal opcodes of
       their queue, rise in word within a queue, are never back to back, never
       in the stop cycle and never to a full queue, and CLEAR is never written
     - ``queues``
     -
   * - The queue RAM wrapper is replaced by ``etq_ram_1r1w_model.sv``, which
       keeps the first 16 entries and answers any other address with free
       data. A trace of the proof's depth pushes fewer than 16 instructions,
       so the free data is never read as an instruction
     - ``queues``
     - Both RAM ports with their one-cycle read and old data on a
       same-address write
   * - Register bank answers (block, defer, done, error, read data) are free
     - ``regs_axi``
     - The whole AXI4-Lite front end

Each checker is written against the ports that its unit has today, so a change
of a unit's ports means a change of its harness. The boxcar checker
(``etq_window_rules``) already takes the start bus ``etq_window_cmd_t`` and a
close mask per word, and its harness maps today's one-start command and result
lanes onto them.

Results
-------

.. list-table:: Last run of ``make formal`` (two proofs at a time, on a shared machine)
   :header-rows: 1

   * - Proof
     - Result
     - Seconds
   * - ``regs_axi``
     - PASS
     - 2
   * - ``result_stream``
     - PASS
     - 71
   * - ``result_stream_cover``
     - PASS
     - 3
   * - ``timebase_drain``
     - PASS
     - 114
   * - ``timebase_preroll``
     - FAIL, listed as a known failure
     - 2
   * - ``timebase_cover``
     - PASS
     - 5
   * - ``branch``
     - PASS
     - 292
   * - ``branch_cover``
     - PASS
     - 227
   * - ``queues``
     - PASS
     - 235
   * - ``boxcar``
     - PASS
     - 164

The whole run took 9 minutes 47 seconds of wall time with two proofs at a time,
while other jobs loaded the machine (an earlier run of the same proofs took 7
minutes 32 seconds). With one proof per core the longest proof sets the wall
time. ``branch`` took up to 292 s, so a slower machine can reach the 420 s
time-out, which fails the target.

Reaching the checks
-------------------

A bounded proof says nothing about behaviour that its depth cannot reach, so
the cover proofs show that the interesting cases happen inside the depth. For
``boxcar`` and ``queues`` a cover run did not finish within the time budget,
so each proof was run once by hand on a copy of its unit with one planted fault
(never in the product), and the fault was found. Their checkers carry cover
statements for such a run.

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

Known failures
--------------

``timebase_preroll`` fails because the timebase starts a run at word 0 and has
no pre-roll, while the interface specification (Timebase and port alignment)
starts a run at ``W = -16``. The counterexample is a START from idle: the first
running cycle reads ``W = 0``.

What is not proved
------------------

* Liveness beyond the stated bounds, such as a push that is eventually
  delivered. The bounded proofs hold only to their depth.
* CLEAR, illegal opcodes, duplicate commands and late instructions at the
  queues, and several instructions of one queue on one word.
* Table commits during a decision, and table entries from 4 on.
* The boxcar's several starts in one word and the close buffer, which do not
  exist in the current RTL.
* Two tones at the branch unit, and a tone mask with more than one tone.
* The whole register file (``etq_regs``), the pulse player and the top level.

After a change of these units
-----------------------------

Each proof must be run again when its unit changes. The pre-roll, several
window starts per word, the close buffer, the record order and a deeper result
staging change ``timebase_preroll`` (which should then pass and leave the
known failures), ``boxcar`` (whose harness then connects the start bus and the
close mask directly), ``result_stream``, ``branch`` and ``queues`` (whose tone
queue then drives the start bus).
