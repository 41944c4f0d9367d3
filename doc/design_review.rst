Design review
=============

The plan was reviewed before design work by working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the latency and width budgets. A second round of cases came
from reading the plan and the requirements again. Each case below held for the
plan as first written. A third round worked cases through the specification
itself, after the plan's fixes were written into it. A fourth round worked
cases through the change to several window starts per word and the pre-roll,
which gave the next five rows. A fifth round read the design of the
sequencer, the pulse player and the readout result path against the
specification and gave the row after them. A sixth round worked accesses that
meet at the register port's fastest rate through the register file's delayed
writes and gave the last row. The table gives the fix
that the specification and the design carry now and the test that covers it,
or "no test yet". Test names are module and test case under ``dv/``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - A SET_PHASE and a PLAY on one sample of a drive queue (and SET_FREQ
       with WINDOW on a tone queue): issued one per cycle exactly ``LEAD``
       ahead, the second reached its unit a cycle late and played a word late
       with LATE.
     - Serious
     - Queues issue up to ``AHEAD`` words early and each command carries its
       word and offset. One command of each kind per word and queue; a second
       is dropped with ILLEGAL.
     - ``test_readout_groups`` (``test_tone_groups``, ``test_drive_groups``,
       ``test_group_burst``) and
       ``test_control_errors.second_command_of_a_kind``
   * - Back-to-back windows shorter than eight samples need several window
       starts in one word (4-sample windows at samples 800 and 804).
     - Serious
     - First kept as a limit of one window start per tone and word. Fixed
       later by the change to several window starts per word (see the row on
       samples 800 and 804 below).
     - ``test_readout.test_two_starts_in_one_word`` and
       ``test_readout.test_short_windows_in_one_word``
   * - A taken WAIT_BRANCH whose skip passes the head buffer left the
       instruction after the skip in RAM, so the next PLAY at the resume
       distance went late.
     - Serious
     - While waiting, the queue prefetches both continuations and the outcome
       only selects one.
     - ``test_feedback_resume.resume_distance`` (skips 0, 1 and 12, taken,
       not taken and timeout)
   * - The wait's sample offset was dropped, so a window closing in the wait's
       word but before its sample satisfied the wait with a stale state.
     - Serious
     - Results carry close word and offset, and a tone counts only for a close
       sample at or after the wait's sample.
     - ``test_feedback_resume.wait_offset_rule`` and
       ``test_branch.test_wait_offset_rule``
   * - STOP then START: a queue blocked on a wait hung, an aborted result
       satisfied an arm of the next run, and a window issued before STOP
       opened after it.
     - Serious
     - STOP flushes the queues once, discards commands for later words,
       cancels arms and closes open windows ABORTED. A 64-cycle drain follows,
       and a START during it is held.
     - ``test_control_modes`` (``stop_while_waiting``, ``stop_word_rules``,
       ``stop_then_start``) and ``test_random.random_stops_gaps_and_stalls``
   * - Multi-word settings rewritten under traffic: a threshold written low
       half first was zero for results in between, and a table entry matched
       a new MASK with an old VALUE.
     - Serious
     - Shadow sets per tone and one shadow entry for the table, each copied
       whole by a single commit write.
     - ``test_readout.test_settings_change`` (unit),
       ``test_branch.test_table_change`` (unit) and
       ``test_feedback_random.random_branches`` (table rewritten while
       running)
   * - All tones running back-to-back 8-sample windows made 16 records per
       cycle against a stream of one record per cycle, so records dropped with
       ``tready`` high.
     - Serious
     - One 128-bit record slot per tone in every transfer, ``tkeep`` marking
       the filled slots.
     - ``test_control_stream`` (``every_tone_full_rate``,
       ``every_tone_backpressure``)
   * - A one-port queue RAM lost a read slot to every push, so a queue issuing
       every word while software pushed went late after about 33
       instructions.
     - Serious
     - Queues use a one-read one-write RAM.
     - ``test_control_modes.queue_streaming``
   * - A feedback start met a running pulse that read bank 0 in the cycle in
       which the new pulse's word 0 was due, so the conditional pulse missed
       ``W + 32``.
     - Minor
     - A fixed early read slot for word 0 between start decode and the RAM
       address stage.
     - ``test_player.test_feedback_phase`` (unit, every running phase) and the
       feedback sweeps of ``test_feedback``
   * - A SET_PHASE and a PLAY on word 16, the first word that a program may
       use, issued in cycles 0 and 1 after START, so the PLAY went late. The
       same happened to the second instruction after a branch outcome.
     - Serious
     - Queues issue while the block is idle, so a program pushed before START
       is issued in advance. After an outcome, the nth instruction is on time
       from word ``W + 35 + n``, and the specification publishes that rule.
     - ``test_readout_groups.test_groups_on_first_word`` and
       ``test_feedback_resume.resume_pair_one_word_early``
   * - Software writes STOP, pushes the next program and writes START without
       polling. A queue held in flush for the whole drain would have dropped
       the push silently.
     - Serious
     - The flush happens once, in the stop cycle, and takes partial pushes and
       skip counts with it. Later pushes are kept and issued from the first
       idle cycle.
     - ``test_control_modes.stop_push_start_without_polling``
   * - Commands kept in per-kind lists inside every unit needed lists of about
       24 entries per kind to cover a queue running ``LEAD + AHEAD`` words
       ahead.
     - Minor
     - The issued-but-not-applied instructions stay in the queue (at most
       nine) and reach their unit exactly 15 cycles before their word, so the
       units need no lists. The behaviour at the ports is unchanged.
     - Every top-level test, whose model applies the issue rules of the
       specification cycle by cycle
   * - A queue that counted an issued instruction until it took effect could
       hold only nine instructions in any 16 words, so a program with one
       window per word went late from its tenth window.
     - Serious
     - An issued instruction counts only until its delivery cycle, 15 cycles
       before its word, and a new one can issue in that cycle.
     - ``test_control_modes.queue_streaming`` and
       ``test_readout_groups.test_group_burst``
   * - Commit boundaries given in timebase words could not be applied across
       runs or to a commit written while idle.
     - Serious
     - The boundaries are given in clock cycles from the commit write, so a
       commit while idle applies to the whole next run.
     - ``test_readout.test_settings_change`` (unit) and
       ``test_feedback_random.random_branches``
   * - STOP cancelled the arm of a waiting queue but did not end its wait, so
       the queue never issued again.
     - Serious
     - The flush in the stop cycle also ends every wait.
     - ``test_control_modes.stop_while_waiting``
   * - A program pushed during the drain and started by a held START was not
       issued in advance, so its second instruction on word 16 went late.
     - Minor
     - Queues issue during the drain as they do while idle.
     - ``test_control_modes.stop_push_start_without_polling``
   * - The waveform table write was given two different deadlines.
     - Minor
     - One rule: a write accepted in cycle ``c`` is used by pulses whose first
       word comes in cycle ``c + 13`` or later.
     - ``test_player.test_wave_table_timing`` (unit)
   * - The stream's no-drop claim failed in the cycles after a stall, when the
       staging was still full.
     - Minor
     - The claim holds while ``tready`` has been high since the staging was
       last empty.
     - ``test_control_stream.every_tone_backpressure``
   * - An envelope access can wait for hundreds of cycles while pulses start on
       every word, and the register port waits behind it.
     - Minor
     - An envelope commit or read waits at most 32 cycles for its bank and is
       otherwise refused with SLVERR and no effect, so no register access
       waits behind playback for longer than the bound the specification
       states.
     - ``test_envelope_access`` (``stop_behind_envelope_commit``,
       ``envelope_access_dense``) and
       ``test_player.test_envelope_access_every_word`` (unit)
   * - Samples 0 to 127 of a run cannot carry an instruction, because commands
       need 16 words of notice.
     - Minor
     - Fixed by the pre-roll after START (see the last rows).
     - ``test_preroll.test_commands_on_word_zero``
   * - The NCO is specified only to within 2 LSB, so a state near a threshold,
       and the branch that depends on it, cannot be predicted.
     - Minor
     - The specification gives the band, and tests keep projections outside
       it.
     - The top-level feedback and readout tests check their settings against
       the band
   * - Two 4-sample windows at samples 800 and 804 on one tone: the second
       start was dropped with ILLEGAL and gave no result, though windows of
       any length may follow each other back to back.
     - Serious
     - Up to eight window starts per tone and word, one per sample. A second
       WINDOW on one sample is dropped with ILLEGAL. The word's last close
       feeds the branch unit and every record leaves in window order.
     - ``test_windows_short`` (``test_four_sample_windows_800_804``,
       ``test_one_sample_windows_on_word_zero``,
       ``test_carried_window_then_seven``, ``test_truncation_inside_a_word``,
       ``test_wait_on_a_burst_of_closes``, ``test_stop_in_a_burst``) and the
       model checks ``test_window_starts_on_every_sample_of_a_word``,
       ``test_carried_window_and_truncation_inside_a_word`` and
       ``test_wait_on_several_closes_in_its_word``
   * - One-sample windows on 16 consecutive samples: a queue issues one
       instruction per cycle with nine in reserve, so the eleventh window was
       late and landed two words later.
     - Serious
     - The specification states the rate bound (no ``k`` consecutive words
       hold more than ``k + 8`` instructions of a queue) and names the first
       late instruction. The model and its window train generator keep to it.
     - ``test_windows_short`` (``test_longest_burst_at_the_bound``,
       ``test_every_length_at_the_rate_bound``),
       ``test_preroll.test_full_reserve_on_word_zero`` and the model check
       ``test_rate_bound_matches_the_issue_rules``, which compares the bound
       with the issue rules on 150 random programs
   * - A settings COMMIT while closes wait for the serial discriminator: a
       close could be judged by a set committed after its close word, outside
       the commit window.
     - Minor
     - The commit window is widened. A result whose close word's ADC word was
       accepted 32 cycles or more before the COMMIT uses the old set, and one
       accepted 16 cycles or more after it uses the new set.
     - ``test_windows_short.test_commit_around_a_burst`` (a COMMIT at every
       offset from 20 cycles before to 36 cycles after a burst of eight
       closes) and the model check ``test_settings_commit_window``
   * - A SET_PHASE and a PLAY on the first word that a program could use
       after START: the PLAY issued one cycle after the SET_PHASE and was
       late, and samples 0 to 127 could carry no instruction.
     - Serious
     - START begins a pre-roll of 16 cycles in which ``W`` counts from -16,
       and queues count ``W`` as -16 while idle or draining, so a program
       pushed before START can hold nine instructions on word 0.
     - ``test_preroll`` (``test_commands_on_word_zero``,
       ``test_full_reserve_on_word_zero``, ``test_time_in_the_pre_roll``,
       ``test_start_in_the_first_cycle_after_reset``) and
       ``test_feedback_resume.resume_pair_one_word_early`` after a branch
   * - Software writes STOP, pushes the next program during the drain and
       writes START: if the flush lasted the whole drain, the push was
       answered OKAY and lost.
     - Serious
     - The flush happens once, in the stop cycle. Later pushes are kept, and a
       held START begins its pre-roll when the drain ends. A STOP in the
       pre-roll ends the run before any command takes effect.
     - ``test_preroll`` (``test_start_held_in_the_drain``,
       ``test_stop_in_the_pre_roll``) and
       ``test_control_modes.stop_push_start_without_polling``
   * - Two taken arms, or a feedback start and a PLAY, meet on one channel
       on a word after the stop word, handed off or decoded up to 11 cycles
       before the stop cycle. Neither start plays, but COLLISION counted one.
     - Minor
     - A collision counts on the word of its starts. The counters hold each
       collision until its word and drop those still held in the stop cycle,
       so a collision on the stop word counts and one on a later word does
       not.
     - ``test_review_cases`` (``arm_collision_at_stop``,
       ``play_collision_before_stop`` and the four ``collision_*`` cases on
       the stop word and the word after it)
   * - An envelope commit that waits for its bank takes its group, address
       and channel from the register file's copy of the commit write. A copy
       of the design whose write copy loaded in every cycle offered the next
       write's address and group, and no assertion fired.
     - Minor
     - The design keeps the copy until the next write, which waits for the
       commit's answer. ``etq_regs_env`` now asserts that a waiting commit's
       group, address and channel stay unchanged until it is placed or
       refused.
     - The assertion in every top-level simulation, with waiting commits in
       ``test_register_timing.envelope_group_full_speed`` and
       ``test_envelope_access``

Decoder
-------

The decoder's plan was reviewed in the same way before its design work, by
working sessions, limits, errors and mode changes through it and recomputing
its budgets. The table gives each failing case, the fix that the decoder
specification (``doc/decoder_interface.rst``) and the design carry now, and the
tests that cover it in both builds. Test names are the entries of the
manifests under ``dv/dec/``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - ``D = 3``, Z basis, five rounds, with programs that first make a
       reset measurement of every qubit. Data records had no sequence filter,
       so the reset records were taken as the final readout and the end record
       gave a wrong outcome with no flag. One sequence base for all ancillas
       also failed when one tone ran 1,000 calibration windows between
       sessions.
     - Serious
     - Every map entry carries its own sequence number, the first round of an
       ancilla or the final readout of a data qubit. A data qubit takes only
       the record with that number, and an ancilla's records before its first
       round are ignored without a count.
     - ``dec_err_d1_reset_measurement_*``, and ``dec_system_small``, whose
       sequencer programs start with a reset measurement on every tone
   * - ``D = 7`` with rounds every microsecond and START written 3,000 cycles
       before the first records. A timer that ran from the oldest incomplete
       round filled rounds 0 to 2 and counted their real records STALE. A
       timeout long enough for the start-up then made every record EARLY for
       the rest of the session after one record was lost.
     - Serious
     - A round's timer starts with the first record of that round or a later
       one. A record of round ``r + 1`` fills the same ancilla's missing round
       ``r`` at once, because a tone's records arrive in window order. The
       timeout then only covers the skew between sources.
     - ``dec_err_d2_start_delay_*``, ``dec_err_d2_lost_record_*``,
       ``dec_err_d2_silent_source_*`` and ``dec_err_d2_skew_*`` (skew 20
       cycles under and over the timeout)
   * - A flood pipelined in two stages: after a growth step joined two
       vertices, one key register loaded the stale stage register, no key
       changed in that cycle, the change OR reported a quiet cycle and a
       merged even cluster was decoded as two odd ones.
     - Serious where the flood is pipelined
     - A phase ends only on a cycle in which no register of that phase
       changed, pipeline registers included, so a quiet cycle is the fixed
       point.
     - The ``merges`` case of ``dec_engine_x_*`` and ``dec_engine_z_*``: pairs
       of defects one to six edges apart along each of the six directions,
       over the whole window, bent walks and merges of three, every commit
       exact
   * - A decoder reset of 10 microseconds while the sources keep streaming.
       The sources hold the offered transfer and stage more, so those records
       reach the decoder after the reset. The plan said they were lost, so a
       model written from it predicted wrongly.
     - Minor
     - The specification says that held records arrive after the reset, are
       ignored outside a session and are classified by the next session's
       sequence numbers.
     - ``dec_err_d4_reset_held_*`` (a reset of 1,000 cycles, START in the
       first cycle after it, then an exact session) and
       ``dec_err_reset_mid_*``
   * - ``N_ROUNDS = 1``: the other type has no detector rows, so its last
       decode never ran and an end record that waited for it hung.
     - Minor
     - A type with no detector rows in a session is finished when the last
       ancilla round completes.
     - ``dec_err_d5_one_round_*`` in both bases
