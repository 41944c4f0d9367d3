Known issues
============

This list holds the tests that fail, the targets that are not met, the
features that are not built yet and the weaknesses that are known. Each line
gives the reason. Tests that are expected to fail are also listed, one per
line, in ``dv/known_failures.txt``, which ``make test`` reads so that they are
reported as known failures and do not fail the run.

Every feature of the sequencer and of the decoder is built and tested at the
top level, and every target of the requirements is met by the make target that
measures it (see the README), except those listed under "Targets not met".

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Reason and best figure
   * - Large decoder build in ``make coverage``
     - ``make coverage`` measures the decoder in its small build only. The
       large build's Verilator model took 1,324 CPU seconds to compile and run
       one entry with the usual optimization, and 668 CPU seconds to compile
       alone without optimization, which is about a tenth of the whole CI
       budget. Its one run that was measured (``dec_err_aborted_large``)
       reached no decoder line, branch or cover point that the small build's
       list misses, as both builds share every source line.
   * - Half the CI cost
     - CI's CPU seconds were to come down to half of the 15,018 s that
       ``.ci/run`` took at commit 1ea37f3 on an 8-core machine. Runs of
       ``.ci/run`` on clean clones on 8 cores took 6,424 CPU seconds at
       commit 45ca443 and 7,386 at commit 8c9411f on the machine of that
       time, and 9,057 at commit 4908d77 on a later machine with nothing
       else running (lint 186, test 5,714, elab 4, mutants 539,
       coverage 1,527, formal 1,087). Machines of this kind differ in speed:
       three of the longest test entries, run at commit 2f0bd94 on the later
       machine, took 230, 368 and 550 CPU seconds against 191, 320 and 448
       for the same entries in the run at 4908d77, so the changes since
       2f0bd94 did not make them slower. Commit 1ea37f3 was not run on either machine, so
       the figures do not show the saving. On two cores two times slower than
       the later machine, the run at 4908d77 would take about 150 minutes,
       over CI's 120. The simulator's own evaluation of the design takes
       about two thirds of every test run, and no test, seed or run length
       was cut.
   * - Every proof within half its time-out
     - In the last three runs of ``make formal`` inside ``.ci/run`` (eight
       proofs at a time on 8 cores, commits 45ca443, 8c9411f and 4908d77)
       ``branch_cover`` took 221 s, 246 s and 267 s of its 420 s time-out.
       Every other proof took 164 s or less. The settings tried on it are
       listed in ``doc/formal.rst``.

Failing tests
-------------

No test fails.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Envelope access during dense playback
     - Word 0 of every pulse lies in bank 0. While pulses start on every word
       of a channel, its bank 0 is never free, and every envelope commit or
       read of an even group there is refused with SLVERR after its 32-cycle
       wait. The model's bank schedule predicts placement and refusal only in
       the read and commit cases of ``top_envelope_access_*``. The other
       envelope tests check each refused access against the answer cycles of
       the specification and give the model only the accesses that were
       placed.
   * - Envelope read right after a commit
     - The model accepts the old or the new group in a read whose AR
       handshake completes within 40 cycles after a commit write, because it
       does not place commits. The specification gives the new group from the
       commit's answer cycle on. The envelope tests check the reads in and
       after that cycle against the written samples themselves.
   * - Result vector in the stop word
     - When the stop word holds a regular close followed by the ABORTED close
       of a window cut at its last sample, the branch unit sees only the
       word's last close, which is ABORTED and updates nothing. The
       specification lets the regular close update the vector. Every outcome
       after the stop word is cancelled and START clears the vector, so no
       port shows the difference. This was found by reading the design and is
       not tested.
   * - Drops under backpressure
     - The specification leaves the latency from a close to its record open,
       so the model cannot say which records a stall drops. Once
       ``i_res_tready`` has been low, the tests accept any set of drops that
       keeps one record or one counted drop per window, in window order.
   * - State near a threshold
     - The NCO is specified only to within 2 LSB, so the state of a result
       whose projection lies within the band given in the specification cannot
       be predicted. Tests keep their projections outside it.
   * - Player arithmetic below the output tolerance
     - The DAC output is checked within the specification's 5 LSB against the
       ideal carrier, so an arithmetic fault of a few LSB in the player's sum
       passes every test. Mutant m45 is such a fault and is waived.
   * - NCO storage for STOP
     - Each NCO keeps a short history of frequency and phase settings so that
       commands for words after the stop word can be undone, about 500 to
       1,000 flops per NCO.
   * - Area of the readout path
     - The boxcar with per-sample masks and prefix sums is about twice the
       size of the earlier two-lane boxcar, and the close buffers, the second
       discriminator per tone and the 16-record staging add more state. The
       small build grew from 97,886 to 125,392 registers (``make synth``).
   * - Setup margin
     - ``make synth`` meets the clock by 36 ps in the large build, 20 ps in
       the small build and 6 ps in the large decoder build. Synthesis leaves
       the buffering of nets of high fan-out to the layout, and runs of
       nearly the same sources have moved the worst slack of one build by
       more than 200 ps and put it on other paths, among them paths whose
       RTL did not change. A small change can therefore bring back a failing
       path.
   * - Input paths of the result stream and the counters
     - The stream's ``i_res_tready`` reaches the enables of every output slot
       and staging pointer in its cycle, and a counter clear reaches its
       counter from the AXI write valid through the write's decode. Their
       least slack in ``make synth`` is 303 ps (large build) and 364 ps
       (small build). Both are left as they are, because the slots must load
       in the cycle of the handshake and the specification times a counter
       clear to the cycle of its write.
   * - Depth of the formal proofs
     - Most proofs are bounded and run at reduced sizes to fit the CI budget,
       and ``doc/formal.rst`` gives each depth and cut. The branch proof takes
       one tone and eight live table entries and 40 steps, the queue proof
       stops at 13 steps, the boxcar proof at 30 and the result path proof at
       16, and the result stream's record proofs at 14. Drops and long
       backlogs are seen only in the cover runs. The decoder's round proof is
       bounded at 10 steps, so its record counts are checked over the first
       two cycles of records only, its data-record proof at 14, the session
       proof at 32 and the limit proof at 24 with DECODE_LIMIT up to 12. Row
       contents, commit flips, the cycle of a timeout fill and the drain of
       the row FIFOs are left to simulation.
   * - Arm and queue rules in simulation
     - The queue reference bound into the top-level tests follows the push
       order but not the issue cycles, so it does not check LEVEL, the rate
       bound or the resume distance, only that each instruction is delivered
       on its own word or, when late, within eight cycles of its turn. At a
       CLEAR it discards every instruction behind a wait, or behind the
       first WAIT_BRANCH still listed, keeps the instructions ahead of a
       delivered wait, and treats the others as optional. It stops checking
       a queue until the queue is empty again only where a push meets a
       CLEAR in one cycle while a skip can fall on it, or a taken outcome
       with a skip comes within a cycle of a CLEAR, because the ports do not
       show in which order the design applies the two. It judges a dropped
       second command of a kind by the deliveries of that kind on the words
       where the instruction can take effect. These run from its own word,
       past the word of every older late delivery and from eight words before
       that of every older on-time one, up to the current word. Two identical
       instructions of which one is dropped can be told apart only by LATE,
       and an instruction up to eight words behind an older on-time delivery
       of its kind can be taken for a dropped one where a younger
       instruction with the same fields is delivered. The arm rules accept,
       for a commit inside a decision's span, any outcome that some choice of
       old and new entries gives.
       ``top_table_commit_*`` runs two sweeps of 57 decisions, each decision
       on its own entry, and commits the entry's new version from 8 cycles
       before to 48 cycles after the acceptance of the decision's satisfying
       ADC word, one offset per decision. The first sweep changes either the
       match or the action of an entry, and the second changes both, so an
       evaluation that took the match of the matching version and the action
       of the other would start a pulse that neither version starts. The model leaves a commit inside the span open, so the
       test asks it for the commit at each end of the span and takes the
       outcome that the DAC shows. On a copy whose branch unit decided on a
       table 40 cycles old, ``a_outcome_kind`` and ``a_start`` of the arm
       rules fired and the DAC and branch scoreboards failed. A table 15
       cycles old failed only on the commit accepted in the ADC word's own
       cycle. One a cycle old passed, as the specification allows, because
       the design sees commits accepted up to 14 cycles after the ADC word.
       On a copy whose branch unit took the actions from a table three cycles
       older than the one it matched, the first sweep passed and the second
       failed on the decision whose commit fell between the two (the DAC
       showed neither version's action).
   * - Unit bench agents
     - The boxcar, readout line, result path and result stream benches drive
       all inputs of their unit from one driver, and every unit bench feeds
       its reference from the scenario's items rather than from a monitor of
       the input pins, so an input that a driver applies wrongly shows only
       as a mismatch at the outputs.
   * - Layout unit by unit
     - ``make pnr`` lays out each unit alone with the port delays of
       ``syn/etq.sdc`` on its ports, so the paths between units are timed
       against those budgets and not as they run in the whole block. The
       readout line and the top module add only port registers and gating to
       the units and are not laid out alone. The sequencer needs about 14,000
       hold buffers, and the endpoints behind that count were not analysed.
   * - Gate-level simulation
     - ``make gatesim`` runs the small build's netlist with no delays, checks
       its ports only (the RTL checkers bind into modules that a flat netlist
       does not have) and leaves the large build out. After reset from X,
       about a quarter of the flip-flops stay unknown until first written,
       among them the queues' target and reach registers, which take the
       unwritten RAM's output while their queue is empty. The RTL shows the
       same, and every control output is known.
       ``make gatesim-dec_small`` runs the small decoder's netlist with no
       delays in two entries (reset from X and the commit boundary test) and
       checks its ports only, because the decoder's assertions bind into RTL
       modules.
   * - Large decoder layout
     - ``make pnr`` lays out the small decoder build whole (unit
       ``dec_small``, about 29,000 cells). The large build, about 535,000
       cells after synthesis, is synthesized and timed (``make synth``) but
       not laid out.
   * - Decoder BACKLOG round
     - The specification leaves the engine's speed open, so the model cannot
       tell which round finds a detector-row FIFO full. The BACKLOG test runs
       its stimulus twice around a reset and checks the second run against
       the model with BACKLOG placed where the first run had it, so a FIFO
       that fills a little early or late is not caught, only one that fills
       before ``2D`` rows were pushed. No test or proof finds a FIFO full in a
       cycle in which several rounds complete, where the rounds after the one
       that finds it full must not complete. The round proofs cannot reach
       BACKLOG at their sizes, and that case was seen only in a proof at more
       rounds that is not part of ``make formal``.
   * - Decode engine status ports
     - The engine bench was written before the engine's control ports were
       described in the microarchitecture guide. It checks ``o_busy`` high
       from the third cycle after a decode's last row is taken (or after the
       previous commit is taken, if later) until the commit is offered, and
       ``o_done`` high within eight cycles after the last commit is taken and
       low before it, which is looser than the guide's rules.
   * - Test cases after a failed design assertion
     - The simulator ends a run at its first error, so a failed design
       assertion stops the test at once instead of running on to the time
       limit. The test cases of the same manifest entry that had not run yet
       are then reported as failed without running, and a test case listed in
       ``dv/known_failures.txt`` that trips an assertion takes the later cases
       of its entry down with it.
   * - Timebase assertion after 2^61 words
     - The timebase asserts that ``W`` stays below the first pre-roll word
       outside the pre-roll. A single run of 2^61 - 16 words (about 150
       years) would break it.
   * - Length of the scripts
     - A review asked for the scripts (``scripts/``, ``tools/``,
       ``formal/run.py`` and the Makefile) to be cut to about half of their
       3,000 lines and ``scripts/mutants.py`` to about 400. Two passes brought
       them to about 2,050 lines and the mutant script to about 560. What is
       left of the mutant script is the line scanner and the fault operators,
       which must keep drawing the same lines and faults for the committed
       table, and the checks of each run.
   * - Decoder system test
     - ``dec_system_small`` feeds one decoder input from a real small
       sequencer with normal sessions only. Lost, aborted, late and duplicate
       records, timeouts, STOP, reset and output stalls are tested with the
       source agents alone.
   * - Decoder model at a session's end
     - The model ends a session as soon as its last detector row is complete,
       while the decoder ends it when the last decode commits, as the
       specification says. A record that arrives between the two is counted
       by the decoder and ignored by the model, so the tests send nothing in
       that span. The model also ends a session in the cycle of STOP, so the
       tests wait for the end record before the next START. For the same
       reason the model cannot give a BACKLOG that follows a STOP, whose end
       record carries both STOPPED and BACKLOG, and no test sends that case.
   * - Decoder cases left to the small build or not simulated
     - Counter saturation at 2^32 - 1 and the wrap of ROUNDS and of the round
       fields take too many events to simulate. The closure tests of the
       register port, the map and the input slots run in the small build
       only, so the large build's source ``N_SRC`` and its 16 slots are not
       tried. Records in the two cycles after a CTRL write may or may not be
       taken, and no test sends any there.
   * - Engine geometry tie-breaks
     - The model's own checks prove that every committed correction clears its
       window's defects and compare its failure rate with matching. That the
       correction is the specification's exact one (its parent order and
       growth) rests on the model being written from the specification and on
       the exact comparison with the design in every decoder test.
