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
time unless you set ``FORMAL_JOBS``, and CI runs it with one job per core. You
can run a subset with ``python3 formal/run.py --filter REGEX``. The runner takes
each verdict from the ``status`` file that SymbiYosys writes, so an error, a
time-out (420 s for each proof) or an undecided proof fails the target like a
counterexample. Proofs listed in ``formal/known_failures.txt`` may end in FAIL,
each with its reason, and are reported as known failures. None is listed on the
current design. The last line gives the summed run time of the proofs as
``job seconds``.

The table of the last run is in ``build/formal/summary.txt``, and each proof's
work folder is ``build/formal/<proof>``, with counterexample and cover traces as
VCD files in ``engine_0``. The deep bounded proofs use ABC's ``bmc3``, which
cannot turn a counterexample on a design with memories into a trace, so such a
run ends in ERROR rather than FAIL. For a trace, run the same ``.sby`` with
``smtbmc yices`` at the failing depth.

A proof can be split into several ``.sby`` files that run the same harness and
differ only in the checks that they keep. Each such file removes the other
checks with ``chformal -assert -remove`` after ``prep``, so that ABC and the
solvers see a smaller cone of logic, and together the files of a split proof
keep every assertion of their harness. ``timebase_word`` goes one step
further and turns the checks that ``timebase_state`` proves into assumptions
(``chformal -assert2assume``), which makes the word count checks inductive.
Its PASS holds only while ``timebase_state`` passes, and ``make formal`` runs
both.

Every property is a clocked ``assert property`` of one expression and is also
legal concurrent SVA. The units are read with ``read_slang
--ignore-assertions``, because their own assertions use implications that Yosys
does not take, so a checker sees only the ports of its unit. Assumptions on
the inputs sit in the harnesses and in ``ifdef FORMAL`` blocks of the
checkers, and each harness starts the trace in reset. A free value must
come from a harness input: Yosys reads an undriven net as ``x``, and every
reader of an ``x`` gets its own free value.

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
     - AXI4-Lite rules: BVALID and RVALID held until taken with stable
       responses, one write and one read at a time, exactly one bank act and
       one response per request, address and data passed unchanged, SLVERR
       exactly on a bank error or refusal
     - prove (PDR), unbounded
   * - ``result_stream_handshake``
     - ``etq_result_stream``, two tones
     - AXI4-Stream rules: TVALID held and the payload stable until taken,
       TVALID exactly when some TKEEP bit is set, TKEEP all set or all clear
       in each slot, and zero data in an empty slot
     - prove (PDR), unbounded
   * - ``result_stream_tone0``, ``result_stream_tone1``
     - as above, one proof for the records of each tone
     - Exactly one record or one drop per result, at most 16 staged records
       plus the offered transfer, records of the tone in window order with no
       gap except a counted drop, payload unchanged, a stream that is ready
       and gets no results empties
     - bmc, depth 14
   * - ``result_stream_cover``
     - as above
     - Reached: a drop after 16 staged records, a record taken after a stall
       and in the cycle in which another arrives
     - cover, depth 22
   * - ``timebase_state``
     - ``etq_timebase``
     - RUNNING, the stop cycle, exactly 64 drain cycles, IDLE, START_HELD and
       the start pulse match the reference for any START and STOP sequence,
       and the pre-roll flag is set in exactly the first 16 running cycles
     - prove (PDR), unbounded
   * - ``timebase_word``
     - ``etq_timebase``
     - The word count reads zero while idle, starts at ``W = -16`` and steps
       by one through the run and the drain, assuming the checks of
       ``timebase_state``
     - prove (k-induction, base case 72 steps), unbounded
   * - ``timebase_cover``
     - ``etq_timebase``
     - Reached: a drain into idle, and a held START that starts the next run
     - cover, depth 72
   * - ``branch``
     - ``etq_timebase`` and ``etq_branch``, one tone, two drive channels and
       eight live table entries
     - An outcome exactly at the hand-off cycle (close word plus 20, or
       deadline plus 20) and none otherwise, taken exactly when an entry in
       range matches, timeout exactly at an unsatisfied deadline, starts only
       for taken arms with the winning entry's waveform, collisions counted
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
     - Every open closed before the next one opens, closes exactly on the
       samples of the reference window control with the TRUNCATED and ABORTED
       flags, ``o_overlap`` and ``o_close`` on their cycles, sequence numbers
       in window order from START
     - bmc, depth 30
   * - ``tone_results``
     - ``etq_tone_results`` with its ``etq_close_buffer``, both
       discriminators cut
     - Exactly one record per close, in window order with the flags and I and
       Q it entered with, and the fixed result taken from each word's last
       close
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
   * - Readout results are free, one per tone, with the close word tied to
       the arrival cycle. One tone only, and one symbolic branch table with
       entries from 8 on disabled and no commits. Wait commands are free
       within their contract. For ``branch`` the harness builds the table
       hold, the disabled entries and the result timing into its inputs, and
       for ``branch_cover`` (``BUILT_IN_INPUTS=0``) it assumes them, because
       ABC is faster on the first form and yices on the second
     - ``branch``, ``branch_cover``
     - Word compare, arms, result vector, table match, range pick, start
       resolve and the hold line
   * - Products from the mixer are free, and the start bus is free within
       its contract
     - ``boxcar``
     - Window control, edge masks, accumulators and the result pipeline
   * - Closes are free within the boxcar's contract, and both discriminators
       are replaced by ``etq_discriminator_cut.sv``, which decides freely in
       each path
     - ``tone_results``
     - Last-close pick, close buffer, marker line, decision queue and record
       register
   * - Results at the stream are free, one per tone, numbered in window order
     - ``result_stream_*``
     - Staging, transfer slots and drop logic
   * - Outcomes at the drive queue are free within their contract: only
       after the wait command was delivered and before a STOP, and never both
       taken and timed out. The harness gates a free outcome to that contract.
       Every WAIT_BRANCH carries one symbolic skip count
     - ``queues``
     - Queues, RAMs, head buffers, pending list, dispatch
   * - Pushes use legal opcodes of their queue, rise in word within a queue
       except that WINDOWs share a word on rising samples, stay below word
       2^40, are never back to back, never in the stop cycle and never to a
       full queue, and CLEAR is never written. The harness builds these rules
       into its inputs rather than assuming them, so a free input that breaks
       one pushes nothing. It writes the push number into ``arg[31:16]``, and
       into the length (``arg[15:0]``) of a WINDOW, and the checkers assert
       both numbers and the outcome contract
     - ``queues``
     -
   * - Reset is applied in the first step only. A later reset resets the
       design, the checkers and the harness alike, so it leads to a state
       that the first reset reaches with more steps left
     - ``queues``
     -
   * - The queue RAM wrapper is replaced by ``etq_ram_1r1w_model.sv``, which
       keeps the first 8 entries, answers any other address with free data
       and reads the word bits from 2^40 up as zero. A trace of the proof's
       depth pushes at most six instructions into a queue, so the free data
       is never read as an instruction
     - ``queues``
     - Both RAM ports with their one-cycle read and old data on a
       same-address write
   * - Register bank answers (error, defer, done, refusal, read data) are free
     - ``regs_axi``
     - The whole AXI4-Lite front end

Results
-------

.. list-table:: Run of ``make formal`` with ``FORMAL_JOBS=8`` inside ``.ci/run`` on a clean clone at commit 45ca443, eight proofs at a time on 8 cores
   :header-rows: 1

   * - Proof
     - Result
     - Seconds
   * - ``boxcar``
     - PASS
     - 141
   * - ``branch``
     - PASS
     - 136
   * - ``branch_cover``
     - PASS
     - 221
   * - ``dec_ctrl``
     - PASS
     - 2
   * - ``dec_ctrl_limit``
     - PASS
     - 1
   * - ``dec_frame``
     - PASS
     - 14
   * - ``dec_out``
     - PASS
     - 3
   * - ``dec_rounds``
     - PASS
     - 89
   * - ``dec_rounds_data``
     - PASS
     - 21
   * - ``queues``
     - PASS
     - 108
   * - ``regs_axi``
     - PASS
     - 1
   * - ``result_stream_cover``
     - PASS
     - 5
   * - ``result_stream_handshake``
     - PASS
     - 8
   * - ``result_stream_tone0``
     - PASS
     - 29
   * - ``result_stream_tone1``
     - PASS
     - 24
   * - ``timebase_cover``
     - PASS
     - 6
   * - ``timebase_state``
     - PASS
     - 4
   * - ``timebase_word``
     - PASS
     - 7
   * - ``tone_results``
     - PASS
     - 121
   * - ``tone_results_cover``
     - PASS
     - 12

The 20 proofs took 950 CPU seconds in all. ``branch_cover`` took 221 s of
its 420 s time-out, and every other proof 141 s or less. CI runs one proof
per core, so its wall time cannot be less than that of the longest proof.

The result stream and timebase proofs were split by their checks, as above.
The record checks of the two tones share no staging, so each record proof
drops the other tone's data from its cone, and ABC's ``bmc3`` decides each in
a fraction of the time of the single proof. The handshake rules hold from one
cycle to the next, so PDR proves them for every depth. Under the run state
checks the word count checks are proved by induction, with a base case of 72
steps, so that a fault in the drain ends in a counterexample rather than an
undecided induction. Building the table hold and the result timing of
``etq_fv_branch.sv`` into its inputs cut ``branch`` from about 245 to 170 CPU
seconds, but ``branch_cover`` then took about twice as long, so the harness
offers both forms.

These settings did not make a proof faster and were not kept: yices for
``queues`` and ``tone_results``, bitwuzla and ``btormc`` for ``branch``,
``bmc3`` with CaDiCaL or Glucose, ``scorr`` and ``dc2`` ahead of ``bmc3``,
boolector, ``smtbmc --syn`` and ``--nopresat`` for ``branch_cover``, memories
mapped to registers before the AIGER model is written, and splits of
``branch`` by arm and by drive channel, ``queues`` by queue, ``boxcar`` into
close and tag checks and ``tone_results`` into record and fixed-path checks.

The depths are the deepest that fit the time-out with room. The result
stream's record proofs at 18 steps and ``tone_results`` at 20 did not finish
within 420 s, ``queues`` stays at 13 steps because its fourteenth step was too
slow, and ``boxcar`` at 30 steps, after a run at 34 steps took 373 s. The
branch proof keeps eight table entries live.

Because a bounded proof says nothing beyond its depth, the cover proofs show
that the interesting cases happen inside it. For ``boxcar`` and ``queues`` a
cover run did not finish in time, so each was run on a copy of its unit with a
planted fault (never in the product), and the fault was found. The other
proofs found their planted faults as well (``regs_axi`` and ``tone_results``).
The split proofs and the two branch proofs were run on copies of the design
with these deliberate faults, never in the product:

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Result
   * - The transfer slot of ``etq_result_stream`` reloads during a stall
     - ``result_stream_handshake`` fails ``a_payload_stable`` at step 5
   * - Every record leaves with its sequence number plus one
     - ``result_stream_tone0`` and ``result_stream_tone1`` fail ``a_payload``
       at step 4
   * - The timebase drains for 63 cycles instead of 64
     - ``timebase_state`` fails ``a_drain`` and others at step 68
   * - The timebase keeps its word count at the end of a drain into idle
     - ``timebase_word`` fails ``a_idle_word`` at step 69, and
       ``timebase_state`` passes
   * - ``etq_branch`` never reports a collision
     - ``branch`` fails ``a_collision`` at step 38
   * - ``etq_branch`` never takes an arm
     - ``branch_cover`` leaves ``c_taken`` of both arms unreached

Checkers in simulation
----------------------

``rtl/etq_common.f`` reads ``formal/etq_sim.f``, which binds six checkers into
the units of every top-level test of both builds (``etq_axil_rules``,
``etq_run_rules``, ``etq_window_rules``, ``etq_stream_rules``,
``etq_arm_rules`` and ``etq_queue_sim_rules``). A failing assertion makes the
simulator exit with a failing status, which fails the run in
``dv/run_tests.py`` even where the cocotb test passes. The contracts that the
proofs assume are asserted there on the neighbouring units. Two checkers differ
from their proof versions:

* ``etq_arm_rules`` does not hold the branch table, so it keeps every value an
  entry held during a decision and accepts any outcome that some mix of old and
  new entries gives. It reports one cycle after the hand-off.
* ``etq_queue_sim_rules`` keeps every accepted push in a list and also checks
  CLEAR, illegal opcodes, duplicates, late delivery on ``W + 15`` with LATE,
  and skips, which the proof leaves out.

Planted faults in a copy of the RTL were caught by both: a missing collision
(``a_collision``), a queue fetching one place too far (``a_queue_delivered``),
a queue that loses the first instruction it issues after a CLEAR
(``a_queue_delivered`` in ``top_queue_clear_small`` and
``test_review_cases.clear_while_waiting``), a dropped second command without
ILLEGAL (``a_queue_illegal`` in ``test_review_cases.envelope_wrap``), no LATE
(``a_queue_late``) and a branch table 15 or 40 cycles old
(``a_start`` in ``test_table_commit.commit_sweep``). A table one cycle old is
not caught, and the specification allows it.

What is not proved
------------------

* Liveness beyond the stated bounds. The bounded proofs hold only to their
  depth.
* At the result paths, that no close stays behind at the end of a trace, since
  a backlog of ten needs about 20 cycles to drain.
* At the result stream, drops and a full staging, which are only reached by
  the cover run.
* CLEAR, illegal opcodes, duplicate and late instructions at the queues, and
  instructions of other kinds than WINDOW that share a word. The simulation
  checker covers them.
* Table commits during a decision, table entries from 8 on, two tones at the
  branch unit, a new run at the result paths and the discriminators.
* The whole register file (``etq_regs``), the pulse player and the top level.

Each proof must be run again when its unit changes, and each harness follows
its unit's ports.

Decoder proofs
--------------

The decoder's control half is proved in the same way, unit by unit, with
checkers that watch only the ports of their unit. ``make formal`` runs these
proofs with the sequencer's, and the same checkers are bound into every
decoder simulation. All proofs use the small code, ``D = 3``, with eight
ancillas, nine data qubits and detector-row FIFOs of six rows. The
processing-element array is not in any proof. The phase controller is proved
alone, with the array's change and odd flags as free inputs, which is the
free symbolic result that the array gives the controller.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and sizes
     - Properties
     - Mode and depth
   * - ``dec_rounds``
     - ``etq_dec_rounds`` (``D = 3``) with its FIFOs, data buffer and event
       counts, records to the ancillas only
     - A reference round buffer, which keeps the oldest incomplete round and
       each ancilla's first missing round, judges every record by the rules of
       the specification. ROUNDS advances exactly by the rounds that the
       reference completes in a cycle, up to four, or by one at a timeout
       fill, never past N_ROUNDS. The
       STALE, EARLY, DUPLICATE and MISSING counts of each cycle equal the
       reference's, so every record taken is placed, ignored or counted
       exactly once, and every aborted, lost or timed-out bit counts MISSING
       once. No more rows leave than completed rounds owe the engine of each
       type, LAST comes exactly with the type's last row, and no row follows
       it
     - bmc, depth 10
   * - ``dec_rounds_data``
     - as above, records to the data qubits only
     - as above, for the data row
     - bmc, depth 14
   * - ``dec_ctrl``
     - ``etq_dec_engine_ctrl``, array flags free
     - GROW, PEEL and FLIP last one cycle, PARITY and FLOOD at most
       ``max(S, 9)`` cycles where the array settles within ``S`` cycles of a
       phase (``S = 28`` here, see below). Exactly one commit per decode, held
       until taken, OVERRUN exactly when the decode reached FLIP by the limit,
       a decode started exactly when the window is full in a running session
       with no commit waiting, DONE only after the last commit, BUSY exact
     - prove (PDR), unbounded
   * - ``dec_ctrl_limit``
     - as above, DECODE_LIMIT up to 12
     - A decode with a nonzero DECODE_LIMIT ``L`` reaches FLIP at most
       ``max(L, 8) + 2`` cycles after it starts
     - bmc, depth 24
   * - ``dec_frame``
     - ``etq_dec_frame`` (``D = 3``), engines, round state and events free
     - At most one commit taken per cycle, exactly one commit record for each
       commit taken, with its type, flips, logical flip, LAST, OVERRUN,
       session and first and last round from a reference count of committed
       rows. Exactly one end record per session, after its commits, with the
       session number and basis. A stopped session with quiet engines ends
       within three cycles
     - bmc, depth 32
   * - ``dec_out``
     - ``etq_dec_out``, one data bit
     - TVALID and TDATA held until accepted, TLAST with every record, every
       record offered once and in order, and a drop only when all 8 slots
       stay full through the cycle
     - prove (PDR), unbounded

.. list-table::
   :header-rows: 1

   * - Cut
     - Where
     - Kept intact
   * - The processing-element array is replaced by free change and odd
       flags. The array must settle: no change is reported from cycle ``S``
       of a phase on. The simulation checker asserts this bound on the real
       array with ``S = 2D * V + 4``, the vertices of the window plus the
       reduction stages
     - ``dec_ctrl``, ``dec_ctrl_limit``
     - The whole phase controller
   * - Offsets lie within -8 to 7, N_ROUNDS and ROUND_TIMEOUT within 0 to 4,
       the basis is fixed, and sessions start only after an idle cycle and
       stop at a free STOP. Records arrive only from the first session on,
       as the intake passes them. One proof gives records to the ancillas and
       the other to the data qubits, so that each converges
     - ``dec_rounds``, ``dec_rounds_data``
     - Classification, placement, fills, timers, the round window, final
       row, FIFOs, data buffer and counts
   * - Engine commits, busy and done flags, the data row and the event
       counts are free. Commits keep their contract: only in a session and
       not in its first cycle, held with their data until taken, covered by
       busy, and with 1 to ``2D`` rows. The basis is fixed
     - ``dec_frame``
     - Session control, commit selection, round numbering, frames and both
       record formats
   * - Records are one bit wide, because every bit takes the same path
       through the staging
     - ``dec_out``
     - Slots, pointers, level and drop

``dec_rounds`` is bounded at 10 steps because its last step alone took about
50 s in trial runs.
A session's first records reach the counts at step 8, so the counts are
checked for the records of two cycles, the second judged against the first's
placements, and ROUNDS for the records of five. An earlier harness with
records to every qubit and free 16-bit offsets had reached only step 7 after
two minutes, so the records now go to the ancillas in one proof and to the
data qubits in the other. ``dec_out`` with free 128-bit records passed in
251 s, against 8 s with one bit.

Each proof was seen to fail on a copy of its unit with a planted fault, which
is never put in the product.

``dec_rounds_data`` found a fault in the design. A session stopped with a
data or round timer at zero filled its missing bits in the first cycle of
the next session, because the clear takes effect at the end of that cycle, so
the new session counted MISSING and raised TIMEOUT for the old one. Both
timeouts now wait until the session's first cycle has passed.

In simulation, ``rtl/etq_dec_common.f`` reads ``formal/etq_dec_sim.f``,
which binds ``etq_dec_rounds_rules``, ``etq_dec_ctrl_rules`` (into each
engine, checking the decode limit as well), ``etq_dec_session_rules`` and
``etq_dec_out_rules`` into every decoder simulation of both builds, with the
full record width. The contracts that the proofs assume are asserted there,
including the settling bound of the real array. The round checker stops
comparing ROUNDS, fills and counts with its reference once BACKLOG is raised,
because the design freezes the rounds in the cycle before and the session
ends there. ROUNDS may fall short of the reference in the cycle before, when
rounds after the one that found a FIFO full did not complete, and the checker
then asserts that BACKLOG follows. The closure tests check those counts
against the model.

The decoder proofs leave out the defect bits of each detector row and each
commit's flips (the testbench's model checks both), the moment of a timeout
fill (only that a fill is legal and counted), ancilla and data records in the
same cycle, the check that every owed row leaves a FIFO that is read (its
drain needs more steps than the proofs have, so only simulation reaches it), rounds beyond the proofs' depths, the processing-element array,
the engine's row loading and window slide, the register file, the intake and
the top level.
