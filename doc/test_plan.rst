Test plan
=========

Etamine-QCS is verified by cocotb tests that drive every port of ``etq_top``
and compare every result record, DAC word, outcome, counter and register read
with the Python transaction model in ``dv/model``. The model is written from
the interface specification and is the only source of expected values. The
branch unit, pulse player, NCO, readout line and register file also have
testbenches of their own under ``dv/unit``. Every test is an entry of a
``tests*.toml`` manifest, and ``dv/run_tests.py`` runs the entries.

You run the tests on the simulator with ``make test``, and the coverage runs
on Verilator with ``make coverage``. Both read ``dv/known_failures.txt``, so a
test listed there is reported as a known failure and does not fail the run.

What is checked
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement
     - Tests (manifest entries)
   * - Every pulse and window starts on its programmed sample, with no error
     - ``top_chain_*``, ``top_readout_*``, ``top_readout_groups_*``,
       ``player_pulses``, ``readout_windows``
   * - Exactly one result per opened window, in window order per tone
     - Result scoreboard in every top-level test, ``top_control_stream_*``
   * - Exactly one action per satisfied branch, and none otherwise
     - Branch scoreboard in every top-level test, ``top_feedback_*``,
       ``branch_large``, ``branch_small``
   * - A decision sees a table commit in the cycles that the specification allows
     - ``top_table_commit_*``
   * - Window close to the first conditional DAC sample is 32 cycles
     - ``top_feedback_latency_*``, ``top_chain_*``
   * - Integral within 2^-14 of the full-scale integral
     - ``top_readout_accuracy_*``, ``readout_integral``
   * - NCO SFDR of at least 84 dBc
     - ``nco_readout_advance``, ``nco_player_advance``, ``top_readout_sfdr_*``
   * - Errors and counters of the error table
     - ``top_control_errors_*``, ``top_control_regs_*``
   * - STOP, START and the drain
     - ``top_control_modes_*``, ``top_random_*``
   * - Reset in mid-traffic and an access in the first cycle after reset
     - ``top_control_reset_*``
   * - An envelope read and a commit that wait at the same time are each
       answered in the cycle that the bank reads of playback give. A read of
       a bank held by starts on every word is refused, while a commit to
       another channel or to the other bank of the same channel is placed,
       whether it is offered before, with or after the read. Where both can
       be placed in one cycle, the read goes first.
     - ``top_envelope_access_*`` (``read_and_commit_across_channels``,
       ``read_and_commit_one_channel``)
   * - Random programs with stops, ADC gaps, DAC stalls and backpressure
     - ``top_random_*``, ``top_feedback_random_*``
   * - Random initial state of every flop
     - The ``*_rinit`` entries
   * - Rare handshakes, resets and queue rules that the other tests leave
       out
     - ``top_coverage_gaps_*``
   * - Cases from reading the design: CLEAR during a wait and with skip
       debt, a STOP before a cut, envelope wrap, dense PLAY offsets,
       collisions around the stop word, the longest windows at both ends of a
       word, and the stream staging filled from empty
     - ``top_review_cases_*``
   * - Queues that run late in consecutive cycles: thirty one-sample
       windows on samples 0 to 29 pushed before START (twenty late), and a
       tone program with a SET_FREQ, a SET_PHASE and a WINDOW at random
       samples of every two words. Every late instruction takes effect on
       ``W + 16`` of its issue cycle, and the queue rules bound into the
       simulation hold.
     - ``top_queue_late_*`` (``late_window_train``,
       ``late_random_tone_queue``)
   * - CLEAR of a drive queue that waits on a taken WAIT_BRANCH with a skip
       of 1, after the wait's delivery and between its issue and its
       delivery. The CLEAR discards the PLAY behind the wait, and the skip
       falls on the first push after the hand-off.
     - ``top_queue_clear_*`` (``clear_during_wait``)
   * - Register writes at the fastest rate the port allows: a waveform
       entry rewritten 10 to 15 cycles before a pulse's first word, every
       read-write register read with AR one cycle after its write, pushes
       with CLEAR and STOP between their words, settings and table commits
       two cycles after their last shadow write, and envelope groups whose
       commit is placed, waits for its bank, or is refused and repeated
       alone
     - ``top_register_timing_*``
   * - The synthesized netlist of the small build, from unknown register
       values
     - ``make gatesim`` (``dv/gate/runs.toml``), outside CI

The corner cases named by the requirements are covered by
``test_one_sample_window_on_sample_7``, ``test_two_tones_same_frequency``,
``test_half_band_frequency``, ``test_full_scale_longest_window`` (all in
``top_readout_*``) and ``stream_stall_at_decision`` (``top_feedback_corner_*``).

Decoder
-------

The decoder is verified by cocotb tests on a harness of ``etq_dec_top`` that
compare every commit record, end record, frame and register read with the
decoder model in ``dv/dec_model``, written from the decoder specification. The
model has checks of its own that take their expected values from elsewhere.
``make coverage`` measures the decoder apart from the sequencer (see
"Coverage").

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement
     - Tests (manifest entries)
   * - Every commit record, frame bit and logical outcome exact at error rates
       from 0 to 3%, both bases
     - ``dec_error_rates_*``, and the scoreboards of every decoder test
   * - Round counts of 1, ``D - 1``, ``D``, ``2D``, ``2D + 1`` and many
     - ``dec_round_counts_*``
   * - One data error on each data qubit, one measurement error on each
       ancilla in the first, middle and last round, errors across the commit
       boundary
     - ``dec_data_errors_*``, ``dec_measurement_errors_*``,
       ``dec_commit_boundary_*``
   * - Sessions back to back, output stalls with DROP counted
     - ``dec_back_to_back_*``, ``dec_output_stalls_*``
   * - Every error case of the specification, STOP, START after an end
       record, ``N_ROUNDS = 0``, reset alone in mid-session, an access in the
       first cycle after reset, a random initial state
     - ``dec_err_*`` (``dv/dec/errors/README.rst``)
   * - The register map and sequence numbers at the mod-2^16 edges
     - ``dec_err_registers_*``, ``dec_err_sequence_edges_*``
   * - The review cases D1 to D5
     - See the review table (``doc/design_review.rst``)
   * - The window decode alone, with random and hard defect patterns
     - ``dec_engine_x_*``, ``dec_engine_z_*``
   * - Boundary in space and in time, odd clusters merging, many growth
       steps, DECODE_LIMIT at a decode's length, a full detector-row FIFO, a
       full output staging, STOP with ``N_ROUNDS > 0``, shared and unmapped
       slots, the session number wrap, register writes whose address and
       data arrive in different cycles
     - ``dec_closure_*`` (``dv/dec/closure/README.rst``)
   * - One record that completes several rounds at once, followed one to
       twelve cycles later by a record three rounds ahead, by repeated
       records of the completed rounds, and by a round timeout. Repeats of
       those rounds in the next cycle count STALE, and offsets ``2^15`` past
       the old R0 in the next cycle are read against the new R0, with
       ``N_ROUNDS = 0`` and ``N_ROUNDS > 0``
     - ``dec_rounds_together_*`` (``dv/dec/rounds/README.rst``)
   * - Qubit-map writes at the register port's fastest rate: reads with AR
       one cycle before, in and after the write's cycle, a START two cycles
       after the last map write, and map writes during a session and in the
       cycle after its end record
     - ``dec_map_timing_*``
   * - A sequencer's real result stream
     - ``dec_system_small``
   * - Throughput and latency targets
     - ``dec_throughput_large``, ``dec_latency_large``
   * - Code geometry against stim, corrections that clear their defects,
       failure rate against PyMatching
     - The pytest checks of ``dv/dec_model``, run by ``make test``

Coverage
--------

``make coverage`` compiles each design once with Verilator, with line, branch
and cover point coverage and the assertions on, and runs the entries listed in
``dv/coverage/runs.txt`` on those models. ``scripts/coverage.py`` then merges
the data of every run with ``verilator_coverage`` across both builds and the
unit benches, and counts lines and branches of ``rtl/*.sv`` only. Runs that
compile the same sources share one model.

Verilator counts a line for each statement of a procedural block and a branch
for each arm of an ``if``, ``case`` item and conditional operator. Continuous
assignments and declarations are not counted, and neither are expressions or
toggles. The points of every instance are kept apart in the data and then
summed by source line, so a line counts as covered when any instance of its
module ran it.

The sequencer and the decoder are counted apart, each against its own
target. A point belongs to the decoder when its file is one of the decoder's
(``rtl/etq_dec_*.sv``) or when its instance sits inside one of the decoder's
modules, so the register port that both designs use counts for each design in
its own instances. The target is 90% of lines and 90% of branches in each
design, after the exclusions in ``dv/coverage/exclusions.txt``. Each exclusion
names a file, a source text that must still be found in it, and its reason.
An exclusion can name one design only, as the decoder's register port never
defers an access, and a block exclusion takes every line from one text to
another, for the decoder's constant functions, which run only while Verilator
elaborates. The target fails when either
figure is below 90%, when a cover point below is missed, when an exclusion no
longer matches its file, or when a listed run left no coverage data. The
uncovered lines and branches are written to
``build/coverage/report/uncovered.txt`` and the count of every cover point to
``build/coverage/report/covers.txt``.

CI runs ``make coverage`` after ``make mutants``. ``dv/coverage/runs.txt``
lists the entries that it runs. They are a subset of the top-level entries and
of the pulse player and two-tone readout bench entries that together reach
every line, branch and cover point counted, picked by a greedy set cover over
the coverage data of single runs with the cheapest entries first. The entries
left out stay in the file as comments, and ``make test`` still runs every
entry on the simulator. A change to the RTL or to a test can give a left-out
entry a point of its own, so run the whole list again after one. The
random-start entries (``*_rinit``) and the small build's short-window entries
are never listed, because they are left out for time. Verilator counts the
combinational branches that it evaluates on a random state before reset takes
effect, so the random-start runs would count branches that the design never
takes. The other unit entries add no line, branch or cover point and would
need seven more models. Set ``COVERAGE_JOBS`` to limit the parallel runs.

The decoder's part of the list is eleven entries of the small build's
harness, the fewest whose union reaches every decoder line, branch and cover
point that the small build's harness entries reach together. The others add
nothing to that union and are left out to keep the decoder's share of the
step near 600 CPU seconds. The large build's entries are left out as well.
The small build already reaches every decoder point but two branches that
depend on the register bus timing rather than on the build, and the large
model is too slow to compile. Its compile and one run
(``dec_err_aborted_large``, which reached no point that the small build's
entries miss) took 1,324 CPU seconds and 29 minutes on two jobs, as Verilator
writes 231 MB of C++ for it against 19 MB for the small model. The engine
bench and system entries would need three more models, and
``dec_err_random_start_*`` is left out for the random-start reason above.

Cover points
------------

The cover points are SVA ``cover property`` statements in
``dv/coverage/etq_cover.sv``. That checker is bound into ``etq_top`` and
watches the units' own signals, so it adds no logic to the design, and it is
compiled only for the coverage runs. Verilator counts them with
``--coverage-user``. A point inside a generate loop counts once for each index,
for example ``g_window_offset[3].c_window_offset``.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Cover point
     - Reached when
   * - ``g_window_offset[o].c_window_offset``
     - A window starts on offset ``o``, for each of the eight offsets
   * - ``c_several_starts``, ``c_eight_starts``
     - A tone starts two or more windows in one word, and a window on every
       sample of one word
   * - ``g_window_length[n].c_window_length``
     - A window of 1, 7, 8, 9 or 65,536 samples starts (``n`` = 0 to 4)
   * - ``c_window_truncated``, ``c_window_aborted``
     - A window is truncated by the next start of its tone, and a window
       closes ABORTED on a STOP
   * - ``g_opcode[n].c_tone_push``, ``g_opcode[n].c_drive_push``
     - PLAY, WINDOW, SET_FREQ, SET_PHASE, WAIT_BRANCH and an unassigned
       opcode (``n`` = 0 to 5) are pushed into a tone queue and a drive queue
   * - ``c_deliver_*``
     - Each legal kind of command reaches its unit: window, tone frequency
       and phase, play, drive frequency and phase, and wait
   * - ``c_late_tone``, ``c_late_drive``, ``c_late_and_duplicate``
     - A late instruction in each queue kind, and a late instruction that is
       also a second command of its kind
   * - ``c_illegal_opcode_tone``, ``c_illegal_opcode_drive``
     - An unassigned opcode, or one of the other queue kind, is skipped
   * - ``g_duplicate[k].*.c_duplicate_tone``, ``*.c_duplicate_drive``
     - A second command of one kind for one word is dropped, for every kind
       that each queue kind takes (a second WINDOW on one sample for a tone).
       WAIT_BRANCH has no point, because a queue issues nothing while it
       waits, so a second one never meets a pending one.
   * - ``g_error[b].c_error_raised``, ``c_push_refused``
     - Each of the nine sticky errors of the error table is raised, and a
       push is refused because its queue is full
   * - ``g_outcome[o].g_skip[s].c_outcome_skip``
     - An outcome taken, not taken and timed out (``o`` = 0 to 2) returns to
       a queue whose WAIT_BRANCH has a skip of 0, 1, 2, 3 or more, or one
       that reaches past the instructions pushed so far (``s`` = 0 to 4)
   * - ``g_entry[e].c_entry_wins``
     - Table entry ``e`` wins an arm's evaluation, for all 64 entries
   * - ``c_collision_arms``, ``c_collision_play``
     - Two taken arms start one channel on one word, and a feedback start
       meets a PLAY of the channel's own queue
   * - ``g_fb_phase[p].g_reachable.c_feedback_phase``
     - A feedback start reaches a player with no pulse running, with the
       running pulse on bank 0, on bank 1 with the new start covering the
       rest of the word, in the last word of the running pulse, and one word
       after another start (``p`` = 0, 1, 3, 4, 5)
   * - ``c_play_early_slot``
     - A PLAY start reads its word 0 in the early read slot, because the
       running pulse takes bank 0 in the normal slot. Phase 2 of the group
       above has no point, because the slot takes only a start whose offset
       lies above the running pulse's, and a feedback start is always on
       sample 0 of its word.
   * - ``c_stall_at_outcome``, ``c_stall_at_satisfy``
     - The result stream is stalled in the cycle in which an arm is
       satisfied, and in the hand-off cycle of an outcome
   * - ``c_reset_*``
     - Reset is asserted while running, while stopping, with a window open,
       with an arm waiting, with a pulse playing, with a result offered on
       the stream, and during a register write and a register read
   * - ``c_write_after_reset``, ``c_read_after_reset``
     - A register write and a register read are offered in the first cycle
       after reset ends
   * - ``c_start_*``, ``c_stop_*``, ``c_start_and_stop``
     - START and STOP arrive while idle, running, draining and draining with
       a START held, a held START is carried out, and one CTRL write sets
       both. The stop cycle has no point, because the register port accepts
       a write every second cycle at most and no CTRL write after a STOP can
       reach the timebase in it.
   * - ``c_start_preroll``, ``c_stop_preroll``
     - START and STOP arrive during the pre-roll
   * - ``c_close_waiting``
     - A close waits in a tone's close buffer behind another close
   * - ``c_serial_busy_at_fixed``
     - A tone's fixed path delivers its result while the serial path still
       holds closes of an earlier word or is reading one out
   * - ``c_last_behind_serial``
     - The decision of a word's last close waits while serial records ahead
       of its own record leave
   * - ``c_env_write_refused``, ``c_env_read_refused``
     - An envelope write and an envelope read are refused with SLVERR after
       32 cycles

Decoder cover points
--------------------

The decoder's cover points are in ``dv/coverage/etq_dec_cover.sv``, bound
into ``etq_dec_top`` for the entries whose top is the decoder harness
(``etq_dec_harness``). The system harness and the engine bench get no binding.
Each point counts hits in both stabilizer types together, except the phase
points, which count each type apart (``t`` = 0 for X, 1 for Z).

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Cover point
     - Reached when
   * - ``c_stale_ancilla``, ``c_stale_data``
     - An ancilla record for a round already complete or filled, and a data
       record after the data row's timeout, are counted STALE
   * - ``c_early``
     - An ancilla record more than three rounds past the oldest incomplete
       round is counted EARLY
   * - ``c_duplicate_ancilla``, ``c_duplicate_data``
     - A second record for an ancilla bit of one round, and for a data bit,
       are counted DUPLICATE
   * - ``c_aborted_ancilla``, ``c_aborted_data``
     - An ancilla record and a data record with ABORTED set are placed and
       counted MISSING
   * - ``c_missing_lost``
     - A placed ancilla record fills an earlier round whose record was lost
   * - ``c_timeout_round``, ``c_timeout_data``
     - The oldest incomplete round, and the data row, are filled at
       ROUND_TIMEOUT
   * - ``c_backlog``
     - A completing round finds a detector-row FIFO full and the session
       stops with BACKLOG
   * - ``c_overrun``, ``c_decode_limit``
     - A decode reaches DECODE_LIMIT, and its commit record carries OVERRUN
   * - ``c_drop``
     - A record finds the output staging full and is dropped
   * - ``c_stopped``, ``c_stopped_decoding``
     - STOP ends a running session, and does so while an engine decodes
   * - ``c_end_normal``, ``c_end_stopped``
     - An end record is formed for a session that ended normally, and for
       one ended by STOP or BACKLOG
   * - ``c_boundary_space``
     - A growing cluster fills a space edge to the boundary
   * - ``c_boundary_first_row``, ``c_boundary_last_row``
     - A growing cluster fills the time edge from the session's first
       detector row, and from its last one, to the boundary
   * - ``c_odd_merge``
     - An edge between two odd clusters with different labels grows in one
       step
   * - ``c_row_fifo_full``, ``c_out_full``
     - A detector-row FIFO holds ``2D`` rows, and the output staging holds
       eight records
   * - ``g_engine_type[t].g_phase[p].c_phase_entered``,
       ``g_engine_type[t].g_phase[p].c_phase_left``
     - Each engine enters and leaves IDLE, PARITY, FLOOD, GROW, PEEL and FLIP
       (``p`` = 0 to 5)

Results
-------

These figures come from the runs of ``make coverage`` inside a run of
``.ci/run`` on a clean clone, on eight cores, at commit 4908d77. All 30 runs
passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Result
     - Target
   * - Sequencer lines of ``rtl/*.sv``
     - 1,357 of 1,357 (100.0%)
     - 90%
   * - Sequencer branches of ``rtl/*.sv``
     - 445 of 445 (100.0%)
     - 90%
   * - Sequencer cover points
     - 181 of 181 hit
     - All
   * - Decoder lines, small build
     - 464 of 464 (100.0%)
     - 90%
   * - Decoder branches, small build
     - 250 of 250 (100.0%)
     - 90%
   * - Decoder cover points, small build
     - 48 of 48 hit
     - All

The large decoder build is not measured, as ``doc/known_issues.rst`` says.

Verilator counts statements in procedural blocks and the arms of ``if``,
``case`` and ``?:``. Continuous assignments and expressions are not counted,
so the line figure is coarser than it reads. The exclusions and their reasons
are in ``dv/coverage/exclusions.txt``.
