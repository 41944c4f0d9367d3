Etamine-QCS microarchitecture
=============================

This guide describes the units inside ``etq_top`` and the cycle contracts
between them. Types, widths and constants are in ``etq_pkg``, and the command
kinds that a queue shares with its pending list are in ``etq_seq_pkg``. The
interface specification (``doc/interface.rst``) says what the ports do, and
this page says how the work is split so that each unit can be built and tested
alone.

In the cycle contracts below, ``W`` is the word that ``etq_timebase`` reads in
that cycle, and "cycle ``X``" means the cycle in which the timebase reads
``X``. Word tags (``TAG_W`` bits) are the low bits of a word number and are
compared modulo ``2^TAG_W`` with ``tag_diff``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``etq_timebase``
     - Word counter, run state, START and STOP timing
   * - ``etq_sequencer``, ``etq_seq_queue``
     - One queue per tone and drive channel on ``etq_ram_1r1w``, with its
       head buffers and prefetch, issue of commands, LATE and ILLEGAL,
       WAIT_BRANCH stall and skip
   * - ``etq_seq_dispatch``
     - Pending list of one queue, second-command check, and the command buses
       of each word
   * - ``etq_nco``
     - Phase law, quarter-wave table with first-order correction, eight
       cos/sin pairs per cycle
   * - ``etq_mixer``
     - Real ADC sample times complex LO, full 32-bit products
   * - ``etq_boxcar``
     - Window control, per-sample include and close masks, prefix sums, carried 48-bit sum
   * - ``etq_discriminator``
     - Shift and saturate, projection, two thresholds
   * - ``etq_close_buffer``
     - Per-tone queue of a word's closes, one taken per cycle in window order
   * - ``etq_tone_results``
     - Per-tone fixed and serial discriminators, close buffer and record order
   * - ``etq_readout_line``
     - ADC port registers and, for each tone of a line, NCO, mixer, boxcar and
       result paths
   * - ``etq_branch``
     - Result vector, one arm per drive queue, 64-entry first-match table,
       feedback starts and outcomes
   * - ``etq_pulse_player``
     - Waveform table lookup, two-bank envelope RAM on ``etq_ram_1rw``,
       rotation onto the start offset, its own ``etq_nco``, DAC words
   * - ``etq_regs``
     - AXI4-Lite register file, push staging, shadow sets, counters, errors
   * - ``etq_result_stream``
     - Per-tone staging and the AXI4-Stream master
   * - ``etq_ram_1r1w``, ``etq_ram_1rw``
     - RAM wrappers with one-cycle registered reads

Timebase
--------

The CTRL write accepted in cycle ``A`` reaches the timebase as a one-cycle
``i_start`` or ``i_stop`` pulse in cycle ``A + 1``.

* Idle with ``i_start``: the next cycle is the first running cycle, the first
  of ``LEAD`` pre-roll cycles (``o_preroll``). It reads ``W = -16`` (modulo
  2^61) and carries ``o_start``. ``W`` reads 0 in the first cycle after the
  pre-roll.
* Running with ``i_stop``: the next cycle is the stop cycle. It still runs,
  reads the stop word and carries ``o_stop``, and it keeps ``o_preroll`` when
  it falls in the pre-roll. The 64 cycles after it are the drain
  (``o_stopping``), in which ``W`` keeps counting. Then the timebase is idle
  (``o_idle``) and reads ``W = 0``.
* ``i_start`` in the stop cycle or the drain sets ``o_start_held``. The cycle
  after the last drain cycle is then the first running cycle.
* ``o_running`` is high from the first running cycle to the stop cycle, both
  included, so it covers the pre-roll. Units take commands whenever
  ``o_running`` is high. The converter-port events (ADC gap, DAC stall) count
  only running cycles outside the pre-roll.

Commands
--------

The sequencer delivers each command to its unit in cycle ``word - CMD_LEAD``
(``CMD_LEAD = 15``), exactly, as a one-cycle ``etq_cmd_t`` or
``etq_wait_cmd_t`` with ``valid`` set, the target word tag and the offset. A
late command is retargeted to ``W(c) + LEAD`` for the issue cycle ``c`` and
arrives in cycle ``c + 1``. ``o_late`` and ``o_illegal`` pulse for one cycle
per queue in the cycle after the issue.

While idle or draining the queues issue as if ``W`` were -16 and nothing is
delivered. Commands for words 0 to 8 wait in the pending list and arrive in
the pre-roll, in the cycle in which ``W`` reads their word minus 15, like any
other. The sequencer keeps its own copies of ``W + 1``, ``W + 65`` and
``W + LEAD`` and a flag that marks ``W + 1`` as negative, because instruction
words are unsigned and the pre-roll words are not.

WINDOW commands travel on their own bus, ``etq_window_cmd_t``, one per tone.
In the delivery cycle of word ``w`` it carries every window start of that
word at once: ``start[o]`` is set for a start on offset ``o`` and
``len_m1[o]`` holds its length minus one. The queue's pending list keeps the
starts of one word as separate entries until that cycle. Each command bus
carries at most one command per cycle, so at most one per target word, and the
window bus at most one start per sample. Units therefore need no command lists
of their own, only the pipeline that brings a command to its word.

Commands never arrive in or after the stop cycle. A unit that holds a command
in the stop cycle for a word after the stop word discards it.

Readout pipeline
----------------

Each tone of a line has its own NCO, mixer, boxcar and result paths. The mixer
registers the ADC word itself, recoded into radix-4 digits from -2 to 2, in two
copies: one for the cosine products and one, with every digit negated, for the
sine products. Its first stage then only selects multiples of the carrier and
reduces them to a sum and a carry, and its second stage adds those two. A word
offered in the pre-roll (``i_preroll``) is taken as zeros and is never counted
as a gap.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``W``
     - ADC word ``W`` at the port, recoded and registered in the mixer
   * - ``W + 1``
     - Readout NCO output for word ``W`` (``READOUT_NCO_ADVANCE = -1``),
       products as sums and carries
   * - ``W + 3``
     - Products of word ``W`` leave the mixer (``PRODUCT_LATENCY``)
   * - ``W + 8``
     - Close vector of word ``W`` (``BOXCAR_LATENCY``), entry ``k`` for the
       window whose last sample is offset ``k``
   * - ``W + 13``
     - Fixed result of word ``W`` on ``o_fixed`` (``RESULT_LATENCY``)
   * - ``W + 17`` or later
     - Records of word ``W`` on ``o_record``, one per tone and cycle

Each tone's ``etq_boxcar`` decides word ``W`` in cycle ``W`` from the word's
starts, the window left open by word ``W - 1`` and a start on sample 0 of word
``W + 1``, which cuts the open window at offset 7 of word ``W``. The decision is
an include mask and a close mask over the eight samples, and at most one window
stays open into the next word. In cycles ``W + 3`` to ``W + 5`` the excluded
products are zeroed and the word's prefix sums are formed, restarting after
every close, so the prefix at a close is that window's sum within the word. The
first close of the word also adds the sum carried in from earlier words. You see
the window that closed on offset ``k`` of word ``W`` in ``o_close[k]`` in cycle
``W + 8`` (``BOXCAR_LATENCY``), with its close word tag, sequence number and
flags, and with ``state`` and ``leak`` zero. ``o_overlap`` has one bit set for
each window that closes truncated in word ``W``, in cycle ``W + 1``.

The fixed path takes the word's last close, the valid entry with the highest
offset, through its own discriminator. Its result is the only one that reaches
the branch unit, and it arrives exactly in cycle ``W + 13``.

The serial path gives every window its record. In cycle ``W + 8`` all closes
of the word are registered together, the last one marked, and in the next
cycle they are written in offset order into the tone's close buffer. The
buffer hands one close per cycle to the serial discriminator, which has the
same five stages as the fixed one. A marked close
does not use the serial decision. It takes the state and leakage bits of the
fixed result of its word from a small queue, so the record carries exactly the
bits that the branch unit used. Records therefore leave in window order, one
per tone and cycle.

.. list-table:: Result path sizes
   :header-rows: 1

   * - Store
     - Entries per tone
     - Reason
   * - Close buffer
     - 12
     - With at most ``k + 9`` closes in ``k`` words and one taken per cycle,
       at most 10 closes wait. The two spare entries are covered by an
       overflow assertion.
   * - Fixed decision queue
     - 16
     - One entry per word whose marker has not yet left the serial path
   * - Stream staging
     - 16
     - The specification's staging depth

The discriminator of each path registers its own copy of the live set, whole,
and a close that enters it in the next cycle is judged by that copy. The copy
holds the shift already limited to 24 and the mask of bits that must be sign,
and the Q shifter has a second copy of the shift, so the shifters' selects
start at registers. A close waits at most 10 cycles in the buffer, so the
serial path judges it by the set that reached the line no later than cycle
``W + 19``, and the fixed path by the set of cycle ``W + 7``. The live set
reaches the line two cycles after its COMMIT write is accepted in cycle ``c``,
so every result of a close word up to ``c - 32`` sees the old set and every
result from ``c + 16`` on sees the new one. No set is captured with a close.
An assertion in ``etq_tone_results`` checks that no close reaches the serial
discriminator more than 32 cycles after its close word.

Branch path
-----------

``etq_branch`` takes one result per tone, ``o_fixed`` of the readout lines, in
cycle ``W + 13``. Because it is the word's last close, it carries the highest
close sample of the word, so it both sets the result vector and decides
whether the tone counts for an arm. An aborted result closes only on the last
sample of the stop word, where every outcome is cancelled, so the earlier
closes that the fixed path does not deliver never change an outcome. The unit
registers its outputs ``o_outcome`` and ``o_fb_start`` in the hand-off cycle
``W + 20`` (``HANDOFF``), where ``W`` is the satisfying close word, or
``deadline + 20`` for a timeout outcome. Wait commands arrive in cycle
``T - 15``.

Result stream
-------------

``etq_result_stream`` takes ``o_record`` of every tone and stages up to 16
records per tone. A record that arrives while its staging is full and the
offered transfer is not taken is dropped, and the tone's bit of ``o_drop`` is
set for one cycle. The stream never holds back the result paths.

Pulse player
------------

A start reaches the player in cycle ``T - 12`` (``PLAYER_LEAD``) for a pulse
whose first sample is in word ``T``. Feedback starts arrive there directly.
PLAY commands arrive in cycle ``T - 15`` and are delayed by ``PLAY_DELAY = 3``
inside the player, so both kinds meet in one cycle. The DAC word for word
``T`` is on ``o_dac_tdata`` in cycle ``T``. The player's NCO runs with
``PLAYER_NCO_ADVANCE``.

.. list-table:: Player budget from start to DAC port
   :header-rows: 1

   * - Cycles
     - Stage
   * - 1
     - Start decode and waveform table
   * - 1
     - Early word-0 read slot
   * - 3
     - Envelope RAM read (address, macro, data)
   * - 1
     - Rotate and mask
   * - 2
     - Carrier products
   * - 2
     - Sum, round, saturate
   * - 1
     - DAC port register
   * - 1
     - Spare

Envelope access
---------------

``etq_regs_env`` inside ``etq_regs`` holds one committed group and one read,
each with its own age. Every player shows on ``o_env_bank_free`` which of its
two banks playback leaves free in the current cycle. A bank is held by the
early word-0 read (``early_read``, bank 0), the normal word-0 read
(``start_fetch``, bank 0) and the running pulse's next word (``pulse_fetch``,
the bank of ``pulse_addr_r[0]``), which together make up ``play_busy``.

The registers offer each slot on its channel's ``etq_env_req_t`` port in a
cycle in which its bank (``addr[0]``) is free. When a read and a commit could
both go to one player, the read is offered, because the port carries one
access a cycle. A slot counts as placed in the cycle of its offer. The player
grants the same offer with ``o_env_req_ready``, which the registers only
check with an assertion, because waiting for the grant would add a second
round trip between the registers and the players. The longest envelope path
runs from the player's pipeline registers through ``play_busy`` and the offer
back into the player's RAM port registers. A slot that is not placed within
32 cycles is refused. The player answers a granted read with
``o_env_rsp_valid`` and the 256-bit word three cycles later. A granted write
needs no answer.

Registers to units
------------------

``etq_regs`` raises ``o_start`` or ``o_stop`` for one cycle in cycle ``A + 1``
after the CTRL write accepted in ``A``, and ``o_push_valid`` for one cycle
after an accepted PUSH3 to a queue that was not full. It holds the live
discriminator sets, the live branch table and the waveform tables in flops and
drives them to the units. Event inputs are one-cycle pulses, one bit per
source.

Each accepted write is also registered whole (``delayed_addr_r``,
``delayed_data_r`` and a strobe per region), and every wide register takes
its write from this copy in cycle ``A + 1``: the shadow sets and their
commits, the branch table, the waveform tables, the push staging and the
envelope staging. This keeps the AXI inputs, which arrive late in the cycle,
off the enables of thousands of flops. Only single controls are decoded from
the port in cycle ``A``: CTRL, IRQ_ENABLE, the ERROR and counter clears,
CLEAR, PUSH3, SLVERR, the envelope commit strobe and the load enable of the
copy itself. The next write is accepted in ``A + 2`` at the earliest and a
read takes its data in the cycle after its AR handshake, so a read whose
handshake completes after the write returns the new value, and one in the
write's own cycle returns the old one. The commits land one cycle later than
the write, well inside the cycles in which a unit may use either set. The
waveform table shows a written entry on ``o_wave_table`` already in
``A + 1``, so a start decoded there uses it, as the write timing of the pulse
player requires. The pushed instruction (``o_push_instr``) and the held
envelope commit are formed from the copy, which holds until the next write,
and no write is accepted while an envelope commit waits.

Collisions are counted on the word of their starts, not when a unit reports
them. For a start on word ``T`` the branch unit raises ``o_collision`` in the
hand-off cycle ``T - 12``, and the player raises its own in cycle ``T - 11``,
the cycle after the start decode. ``etq_regs_counters`` delays the branch bit
by one cycle, ORs the two and carries the result to cycle ``T`` through
``COLLISION_LEAD`` stages (``PLAYER_LEAD - 1``). It takes the timebase's
``o_stop`` as ``i_stop``. In the stop cycle it counts the entry for the stop
word and clears every later one, and it drops a branch collision raised in the
stop cycle, because that start is for a word after the stop word too.

Decoder
-------

The decoder (``etq_dec_top``) is a separate block with its own registers. Its
types, record layouts, register offsets and the code geometry are in
``etq_dec_pkg``. The geometry is computed at elaboration by constant functions
of ``D`` (``stab_index``, ``stab_row``, ``stab_col``, ``stab_data``,
``stab_nbr``, ``stab_owns``, ``stab_support``, ``logical_support``), which
have closed forms so that the large build elaborates quickly. The decoder
specification (``doc/decoder_interface.rst``) says what the ports do.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``etq_dec_intake``
     - Registered input fields, per-qubit slot selection, sequence offset
   * - ``etq_dec_rounds``, ``etq_dec_data``, ``etq_dec_count``,
       ``etq_dec_fifo``
     - Four rounds in assembly, classification, fills and timers, the data
       row, detector rows and their FIFOs, event counts
   * - ``etq_dec_engine``, ``etq_dec_engine_ctrl``, ``etq_dec_pe``
     - One engine per type: the window of ``2D`` rows of processing elements,
       the phase controller, the change and odd reductions, commit and slide
   * - ``etq_dec_frame``
     - Session state, both frames, commit and end records, session flags
   * - ``etq_dec_out``
     - Eight-record output staging and DROP
   * - ``etq_dec_regs``
     - AXI4-Lite registers on ``etq_regs_axi``, the qubit map, counters,
       sticky errors and the interrupt

Intake and rounds
^^^^^^^^^^^^^^^^^

``etq_dec_intake`` takes three cycles. The first stage registers 19 bits of
every slot (sequence number, state, ABORTED and a filled bit, which is set only
for a slot of a taken transfer while a session runs). The slot table is padded
to ``2^(SRC_IDX_W + SLOT_IDX_W)`` entries, so the map's ``{SOURCE, SLOT}``
indexes it directly, and the second stage is the registered per-qubit
selection. The third stage registers the offset.

``etq_dec_rounds`` classifies each ancilla record once in its first stage,
against the registered ``R0`` and rounds-left values with 15-bit compares. It
registers the record's kind with its distance from ``R0`` when that is 0 to 7,
and a flag when the distance is ``2^15`` to ``2^15 + 3``, because such a record
reads as a round far ahead instead of far behind once ``R0`` has passed it.
``R0`` can advance by up to four rounds between the two stages, so the second
stage takes the registered advance off the distance to find the record's kind
and slot. In the same cycle it places the record or counts it, fills the
missing earlier rounds, starts the timers, applies a timeout fill to ``R0``
and completes every leading round that is full. Position 0 of the four round
slots always holds ``R0``, and the slots shift down by the number of rounds
completed. The all-ancillas-in AND of each slot is formed from registered
arrival bits and distances for each of the five possible advances, and the
advance of the cycle before selects among them. A registered AND would let
``R0`` lag the completing record and misjudge the records of the next cycles.
A timeout fill completes ``R0`` alone, because the ancillas it fills have no
bits in later rounds. Each timer's compare is registered as an expired flag.

The rounds completed in a cycle give their rows in the next cycle, in round
order, and each FIFO takes up to four rows a cycle. Records that the intake
took in a session are processed even after STOP. BACKLOG instead freezes the
assembly in the cycle that finds a FIFO full and keeps it frozen until START.
In that cycle the rows of the full round are dropped and those of the rounds
completed before it are pushed. No round completes, no timeout fills and no
later row is pushed from that cycle on, and the events of later records are
masked before the counts. The full check gates the completion directly,
because a round a cycle would otherwise complete several more rounds before
the stop reaches the intake. A round completes only while the rows of the
rounds before it in its cycle fit into the FIFOs as they will stand in the next
cycle, so the first round to find a FIFO full is the last to complete. This
check is formed from registered FIFO levels and the registered completed
rounds, so it arrives ahead of the all-in AND. The data row (``etq_dec_data``)
has its own timer and a registered all-bits-in AND. Event bits are summed by
``etq_dec_count`` in a two-stage grouped tree.

A record transferred in cycle ``h`` is placed in ``h + 4``, its completed row
enters the FIFO in ``h + 5`` and is valid at the engine in ``h + 6``. The final
row is valid at the engine in ``h + 8`` after the last data record. A timeout
fill happens ``ROUND_TIMEOUT + 5`` cycles after the record that started the
timer.

Window engine
^^^^^^^^^^^^^

Every processing element holds its key (label and dist, ``key_width(D)`` bits
each), a one-hot parent, its subtree parity, its odd bit, a change flag and the
two-bit growth of the edges it owns. Its id and owned edges are constant input
ports, so every element is the same module. The flood step takes one cycle
and is not pipelined. The element compares all 15 pairs of neighbour keys at
once to find a one-hot winner and compares that against its start key, so the
least of seven costs one compare delay and a select. The parent is recomputed
in every flood cycle and counts as a flood register in the change flag. Rows
that are not loaded read as key (0, 0), which is the boundary, so the top row
needs no select in the flood path.

The controller runs PARITY (with the odd copy), then GROW for one cycle, FLOOD
and PARITY again, until PARITY settles with no odd vertex, then PEEL and FLIP.
The first PARITY needs no flood before it, and a FLOOD that changed nothing
goes straight back to GROW. The change and odd bits reach the controller
through registered reductions per element, per row and over the array
(``REDUCE_STAGES = 3``), and results that belong to cycles before a phase began
are dropped, so every phase lasts its iterations plus four cycles. Each row has
its own copy of the phase and clear registers, driven from the controller's
next phase and kept apart in synthesis, to cut the fan-out.

PEEL registers each row's flips (masked to the committed rows) and the toggles
across the commit line. FLIP xors the rows into the commit registers and slides
the window in the same cycle. Loading resumes while the commit waits for the
frame unit, and the next decode waits until the commit is accepted. The
decode-cycle counter is 0 in the first PARITY cycle, the peel is never decided
before count 8, and an overrun is taken when the count reaches a non-zero
``DECODE_LIMIT`` and is at least 8. At ``D = 7`` a decode took 14 to 39
cycles at 0.1% and 25 to 120 cycles at 1% on the engine bench
(``dec_engine_*_large``, case ``decode_cycles``).

The engine's control ports follow these rules. ``i_session_start`` is a
one-cycle pulse that empties the window and clears the toggles, the commit and
``o_done``, and rows may be offered from the next cycle. ``i_stop`` is a level
(the top drives it from the session not running), and no decode starts while
it is high, but a decode in progress runs to its commit. ``i_time_boundary``
and ``i_decode_limit`` hold through a session. ``o_commit_rows`` is the
number of rows committed. ``o_busy`` is high from the first cycle of a
decode's first phase until its commit is taken, and ``o_done`` rises in the
cycle after the commit of the type's last decode is taken and stays high until
the next session start.

Frames, records and registers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``etq_dec_frame`` takes one commit a cycle, the X engine first, xors its flips
into that type's frame and forms the commit record. The rounds and logical
flip of each type are formed ahead of the selection. It holds the session
state (idle, running, stopping). The engines start decodes only while the
session runs. After STOP or BACKLOG the frame unit waits two stopping cycles
before it reads the engines' busy outputs, so a decode started in the last
running cycle is seen, and forms the end record once neither engine is busy and
no commit is pending. Records go to ``etq_dec_out`` at most one a cycle.

``etq_dec_regs`` decodes the address while the read address is taken and
selects the map, counter and frame words in that cycle, then the short global
words a cycle later, to meet the read answer in ``R + 2``. Counters add each
step as a short low sum and a high part incremented ahead of its carry, so
saturation waits for no full-width carry. START and STOP reach the frame unit
as one-cycle pulses in the cycle after the CTRL write. A map entry is written
in the cycle after its write is accepted, from a registered copy of the write,
so that the AXI inputs do not reach the enables of the whole map. No session
can start before the next write. A read whose address is taken in that cycle
selects the copy a cycle later, in place of the wide word, which keeps the
compare off the address path.
