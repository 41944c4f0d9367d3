Etamine-QCS interface specification
===================================

Etamine-QCS reads out transmon qubits and plays their drive pulses from one
480 MHz clock. Every cycle it takes one word of eight ADC samples per readout
line and gives one word of eight DAC samples per drive channel. A 64-bit
timebase numbers every sample, and every timed action (pulse, window, retune,
wait) names the absolute sample on which it happens. Readout results can start
conditional pulses through a 64-entry branch table, and the first sample of
such a pulse always leaves exactly 32 cycles after the word that held the last
integrated sample.

This page is what you see at the ports and registers. It is written so that a
testbench can predict every port value from it.

Builds
------

Both builds come from the top module ``etq_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - ``N_LINES`` (readout lines)
     - 2
     - 1
   * - ``TONES_PER_LINE``
     - 8
     - 4
   * - Tones in all (``N_TONES``)
     - 16
     - 4
   * - ``N_DRIVE`` (drive channels)
     - 16
     - 4
   * - Instruction queues
     - 32
     - 8
   * - Branch table entries
     - 64
     - 64

Tone ``t`` belongs to line ``t / TONES_PER_LINE``. Frequencies, windows,
coefficients and table contents have their full encoded ranges in both builds.

Clock and reset
---------------

There is one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. The whole block is one reset domain.

While ``i_rst_n`` is low, no port accepts or offers a transfer. Every ready and
valid output is low, ``o_dac_tdata`` is zero and ``o_irq`` is low. Reset
returns every register to its reset value, empties every queue, clears every
counter and sticky error, and leaves the timebase idle. RAM contents
(instruction queues and envelopes) are kept but are not trusted, so you must
reload them after a reset.

Ready and valid outputs rise in the cycle after the first rising edge of
``i_clk`` that samples ``i_rst_n`` high. A transfer that you offer in the first
cycle after reset ends is therefore accepted one cycle later.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Converter word clock, 480 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_axil_aw*``, ``i_s_axil_w*``, ``o_s_axil_b*``
     - in/out
     - 20-bit address, 32-bit data
     - AXI4-Lite write channels (``awaddr``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``,
       ``bvalid``, ``bready``)
   * - ``i_s_axil_ar*``, ``o_s_axil_r*``
     - in/out
     - 20-bit address, 32-bit data
     - AXI4-Lite read channels (``araddr``, ``arprot``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``i_adc_tdata[N_LINES]``
     - in
     - 128 each
     - ADC words, packed array indexed by line
   * - ``i_adc_tvalid[N_LINES]``
     - in
     - 1 each
     - ADC word valid
   * - ``o_adc_tready[N_LINES]``
     - out
     - 1 each
     - High in every cycle out of reset
   * - ``o_dac_tdata[N_DRIVE]``
     - out
     - 128 each
     - DAC words, packed array indexed by channel
   * - ``o_dac_tvalid[N_DRIVE]``
     - out
     - 1 each
     - High in every cycle out of reset
   * - ``i_dac_tready[N_DRIVE]``
     - in
     - 1 each
     - Monitored only, never waited on
   * - ``o_res_tdata``
     - out
     - ``128*N_TONES``
     - Result stream, one record slot per tone
   * - ``o_res_tkeep``
     - out
     - ``16*N_TONES``
     - Byte enables, all ones over a filled slot
   * - ``o_res_tvalid``, ``i_res_tready``
     - out, in
     - 1
     - Result stream handshake
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, OR of the enabled sticky errors

A converter word holds eight signed 16-bit samples. Sample 0, the earliest, is
in bits 15:0 and sample 7 in bits 127:112. The ADC and DAC ports use the same
packing.

Timebase and port alignment
---------------------------

The timebase holds a word counter ``W``. The sample counter is ``8*W + o``,
where ``o`` (0 to 7) is the offset of a sample within its word. An
instruction's 64-bit sample time ``s`` names word ``s >> 3`` and offset
``s & 7``.

While the block is idle, ``W`` reads 0. A CTRL write with START that is
accepted in cycle ``A`` (the cycle in which the later of its AW and W
handshakes completes) begins a pre-roll of ``LEAD = 16`` cycles, ``A + 2`` to
``A + 17``, in which ``W`` counts from -16 to -1 (modulo 2^61). ``W`` then
reads 0 in cycle ``A + 18``, 1 in ``A + 19``, and so on. The queues deliver
the commands for the first words during the pre-roll, so an instruction on any
sample from 0 on can be on time (see "Issue and lead"). Instruction words are
unsigned and are compared with ``W`` as integers, so no instruction lies on a
pre-roll word, and one on a word near 2^61 is far ahead. During the pre-roll
TIME_LO and TIME_HI read ``8*W`` modulo 2^64, ADC words are ignored and
nothing is counted against the converter ports. Port alignment is exact:

* the ADC word accepted in the cycle in which ``W`` reads ``w`` holds samples
  ``8w`` to ``8w + 7``;
* the DAC word presented in that cycle holds the same sample numbers.

Every internal pipeline delay is compensated inside the block. DAC words are
zero in every cycle in which the block is not running and in the pre-roll.

Instructions
------------

Each tone and each drive channel has its own instruction queue of 256
instructions. You push an instruction as four 32-bit writes to the queue's push
registers, word 0 first. The write to PUSH3 commits the instruction.

.. list-table:: Instruction layout
   :header-rows: 1

   * - Bits
     - Push word
     - Field
   * - 63:0
     - 0 and 1
     - ``sample``, the 64-bit sample time
   * - 71:64
     - 2, bits 7:0
     - ``opcode``
   * - 79:72
     - 2, bits 15:8
     - ``skip`` (WAIT_BRANCH)
   * - 95:80
     - 2, bits 31:16
     - ``tone_mask`` (WAIT_BRANCH)
   * - 127:96
     - 3
     - ``arg``

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Name
     - Queues
     - Argument
   * - 0x01
     - PLAY
     - drive
     - ``arg[3:0]`` waveform index
   * - 0x02
     - WINDOW
     - tone
     - ``arg[15:0]`` length minus one (1 to 65,536 samples)
   * - 0x03
     - SET_FREQ
     - both
     - ``arg`` signed frequency word ``F``
   * - 0x04
     - SET_PHASE
     - both
     - ``arg`` phase offset ``PH``
   * - 0x05
     - WAIT_BRANCH
     - drive
     - ``arg[5:0]`` first entry, ``arg[13:8]`` last entry, ``arg[31:16]``
       timeout in words, plus ``tone_mask`` and ``skip``

Unused bits are ignored. Any other opcode, and an opcode in the wrong kind of
queue, is skipped with the sticky ILLEGAL error.

Issue and lead
^^^^^^^^^^^^^^

Commands must reach their units ahead of time. ``LEAD = 16`` words is the least
notice, and a queue may run up to ``AHEAD = 8`` words further ahead. The rules
below decide when an instruction is late.

In each cycle ``c`` a queue issues its oldest instruction if all of these hold:

* the queue is not waiting on a WAIT_BRANCH and ``c`` is not the stop cycle;
* the instruction's word is at most ``W(c) + LEAD + AHEAD``, where ``W(c)`` is
  taken as -16 while the block is idle or draining;
* fewer than 9 issued instructions of the queue are pending;
* the instruction's push completed at least 4 cycles earlier.

An issued instruction is pending until its delivery cycle, the cycle in which
``W`` reads its word minus 15 (the cycle after its issue for a late one while
running), and in that cycle it no longer counts, so another instruction can
issue in it. Nothing is delivered while the block is idle or draining, so
instructions issued then stay pending until the run starts. A skipped or
dropped instruction uses its issue cycle but is never pending.

So a queue issues at most one instruction per cycle and sustains one per word.
It keeps issuing while the block is idle or draining, so a program that you
push before START is issued in advance and its first instructions can lie on
word 0.

An instruction issued in cycle ``c`` is on time if its word is at least
``W(c) + LEAD``. It then takes effect on its own word and offset. Otherwise it
is late. A late instruction takes effect on word ``W(c) + LEAD`` at its own
offset, and sets the sticky LATE error and the late counter. While the block is
idle or draining every instruction on word 0 or later is on time.

Instructions of one queue may share a word, such as a SET_PHASE and a PLAY on
one sample. Each queue applies at most one PLAY, SET_FREQ, SET_PHASE and
WAIT_BRANCH per word, and at most one WINDOW per sample. A second PLAY in one
word would cut the first pulse to less than a word and need two envelope reads
of one bank in one cycle, and a second retune would need two settings for one
sample lane, so these are refused. A late instruction is a command for the
word on which it takes effect, ``W(c) + LEAD``. A second command of one kind
for a word (for WINDOW, for a sample) that already holds one from the same
queue is dropped and sets ILLEGAL, and a late one that is dropped this way sets
LATE as well. An illegal opcode sets only ILLEGAL.

Rate bound
^^^^^^^^^^

Because a queue issues one instruction per cycle at most ``LEAD + AHEAD``
words ahead, it can keep only a limited number of instructions on time. Take a
program that is pushed before START, lies in time order in its queue and holds
no WAIT_BRANCH and no instruction that is skipped or dropped. Its instructions
are all on time exactly when no ``k`` consecutive words (``k >= 1``) hold more
than ``k + 8`` of them. Where the bound is exceeded, the first late instruction
is the first one, in queue order, that together with the instructions before it
makes ``k + 9`` in ``k`` consecutive words ending at its own word. This holds
from word 0 on, however soon START follows the last push.

For example, a tone queue can place nine instructions on one word (eight
WINDOWs and a SET_FREQ), or ten one-sample windows on consecutive samples from
an offset of 0 to 5, and the next one is late. A train of one-sample windows
that starts on offset 6 or 7 spreads over three words, so its first eleven
windows are on time and the twelfth is late. Windows of eight samples or more can follow each
other without end. A skipped or dropped instruction is never pending, so a
program that holds one can keep more instructions on time than the bound
allows. After a WAIT_BRANCH the resume rule below applies.

Instructions in a queue do not have to be in time order. Each is applied on its
own word, but a far-future instruction holds back the ones behind it until it
is issued.

WAIT_BRANCH and the resume distance
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A WAIT_BRANCH arms the branch unit on its sample. From the cycle in which it
issues, its queue issues nothing until the outcome returns. The outcome reaches the queue in the
hand-off cycle (``W + 20``, see Branch unit). The queue issues the first
instruction of the continuation in that cycle and one more in each following
cycle. The nth instruction after the WAIT_BRANCH is therefore on time if its
word is at least ``W + 35 + n``. For the first one this is ``W + 36``, the
resume distance.

* Taken (an entry matched): the next ``skip`` instructions are discarded,
  including ones that you have not pushed yet.
* Not taken (no entry matched) and timeout: the queue continues with the next
  instruction.

Numerically controlled oscillators
----------------------------------

Every tone and every drive channel has its own NCO. The phase of sample ``n``
is ``phi(n) = (F*n + PH) mod 2^32``, where ``F`` and ``PH`` are the values in
force at sample ``n``. SET_FREQ and SET_PHASE take effect from their own sample
on. Earlier samples of the same word keep the previous value. Because the phase
is derived from the absolute sample number, a retune lands on the phase that
the new frequency would have had from sample zero.

``F`` is signed and covers the whole band at either sign. ``0x80000000`` is
half the band (alternating samples). Reset sets ``F`` and ``PH`` to zero. They
keep their values across STOP and START.

The NCO gives ``C(n)`` and ``S(n)``, signed 16-bit, with

* ``|C(n) - 32767*cos(2*pi*phi(n)/2^32)| <= 2``, and the same for ``S(n)``
  with sine;
* spurious-free dynamic range of at least 84 dBc for any ``F``.

Readout
-------

Mixer
^^^^^

For each tone and ADC sample ``x(n)`` the block forms ``I(n) = x(n)*C(n)`` and
``Q(n) = -x(n)*S(n)`` at full 32-bit width. A word whose ADC ``tvalid`` was low
while running is taken as zeros and counted as an ADC gap.

Windows
^^^^^^^

A WINDOW on sample ``s`` with ``arg[15:0] = L - 1`` opens a window over samples
``s`` to ``s + L - 1``. The results are the exact sums of ``I(n)`` and ``Q(n)``
over the window, 48-bit signed. Windows of a tone are numbered in start order from 0
at each START, and the window number modulo 2^16 is the record's sequence
number.

* A window may start on any sample and last 1 to 65,536 samples.
* A window may start on the sample after its predecessor's last, so windows
  of any length can follow each other back to back.
* Up to eight windows of a tone can start in one word, one on each sample. A
  second WINDOW on a sample that already starts one is dropped with ILLEGAL
  and gives no result.
* A window that starts before its predecessor on the same tone has ended cuts
  the predecessor short at the sample before the new start. The predecessor's
  result has the TRUNCATED flag, and the sticky OVERLAP error and the overlap
  counter are set.
* STOP ends every window that would run past the stop word at the last
  sample of the stop word, and its result has the ABORTED flag. A window whose
  last sample lies in the stop word ends normally.

Each window gives exactly one result. A result's close sample is the last
sample that it integrated, and its close word is that sample's word. A tone
closes at most eight windows in one word, and, for a program whose
instructions are on time, at most ``k + 9`` in any ``k`` consecutive words.

The integrated I and Q agree with
``sum(x(n) * 32767*cos(2*pi*phi(n)/2^32))`` and
``-sum(x(n) * 32767*sin(2*pi*phi(n)/2^32))`` to within ``L * 2^16``, which is
2^-14 of the full-scale integral ``L * 2^30``.

Discriminator
^^^^^^^^^^^^^

Each result is discriminated with the tone's live settings:

* ``I24 = sat24(I >>> SHIFT)`` and ``Q24 = sat24(Q >>> SHIFT)``, an
  arithmetic right shift followed by saturation to signed 24 bits. SHIFT
  values above 24 act as 24.
* ``P = A*I24 + B*Q24`` with signed 18-bit coefficients ``A`` and ``B``, exact.
* ``state = P > THR0`` and ``leak = P > THR1``, signed comparisons with 48-bit
  thresholds.

You write the settings into a shadow set and then write the tone's COMMIT
register, which copies the whole set to the live one at once. A result is
always judged by one complete set. Let ``c`` be the cycle in which the COMMIT
write is accepted. A result whose close word's ADC word was accepted in cycle
``c - 32`` or earlier uses the old set, and one accepted in cycle ``c + 16`` or
later uses the new set. In between, either set may be used. A commit while the
block is idle therefore applies to the whole next run.

The state of a result cannot be predicted from this page when its projection
lies within ``E = |A|*(L*2^16 >> SHIFT) + |B|*(L*2^16 >> SHIFT) + 2`` of a
threshold, because the NCO is specified only to within 2 LSB. Tests keep their
projections outside that band.

Branch unit
-----------

Result vector
^^^^^^^^^^^^^

The 32-bit result vector ``RV`` holds the latest state of tone ``t`` in bit
``t`` and its leakage flag in bit ``16 + t``. Bits of absent tones are zero.
START clears it. Each result that is not ABORTED updates its tone's two bits.
The vector "after word ``w``" includes every result that closed in word ``w``
or earlier. When several results of one tone close in one word, the last one
(highest offset) sets the bits.

Arms
^^^^

Each drive queue owns one arm. A WAIT_BRANCH that takes effect on sample
``8T + o`` arms it with the tone mask, the entry range ``first`` to ``last``,
and the deadline word ``T + timeout``. Mask bits of absent tones are ignored.

* A tone in the mask counts once it has a result, not ABORTED, whose close
  sample is ``8T + o`` or later. Results are compared by sample, never by
  arrival.
* The arm is satisfied at word ``W``, the close word of the result that made
  the last tone of the mask count. An empty mask is satisfied at ``W = T``.
* If ``W`` is at most the deadline, the table is evaluated on the result vector
  after word ``W``. Entry ``e`` matches when it is enabled and
  ``((RV ^ VALUE[e]) & MASK[e]) == 0``. The lowest matching entry with
  ``first <= e <= last`` wins (an empty range matches nothing).
* A match is taken. Every channel ``c`` whose ``ACT_ENABLE`` bit is set starts
  waveform ``ACT_WAVE[c]`` at sample 0 of word ``W + 32``. Bits of absent
  channels are ignored.
* No match is not taken and starts nothing.
* An arm that is not satisfied by its deadline word times out in cycle
  ``deadline + 20``. It is not taken, starts nothing, and sets the sticky
  TIMEOUT error and the timeout counter.

The outcome returns to the queue in cycle ``W + 20`` (the hand-off cycle), or
``deadline + 20`` on a timeout. The latency from close word to conditional
pulse does not depend on the number of tones, the matching entry or the number
of results.

Arms satisfied at the same word resolve in parallel on the same vector. When
two or more taken arms start the same channel on the same word, the
lower-numbered arm wins and the channel counts one collision for that word
(sticky COLLISION and counter). A feedback start and a PLAY from the channel's own queue on the same
word meet in the player: the feedback start wins and the PLAY is dropped. A
channel counts one collision for a word, whatever was dropped on it.

A collision belongs to the word of the starts that meet, and it is counted as
an event of the cycle in which ``W`` reads that word.

Table entries
^^^^^^^^^^^^^

You write an entry into the shadow entry and then write its index to
TBL_COMMIT, which copies the shadow into the entry at once. An evaluation sees
either the old entry or the new one, never a mix. Let ``c`` be the cycle in
which the commit is accepted. An arm satisfied at a word whose ADC word was
accepted in cycle ``c - 32`` or earlier sees the old entry, and one in cycle
``c`` or later sees the new entry. In between, either may be seen.

Pulse player
------------

Each drive channel has 4,096 complex envelope samples (16-bit ``EI`` in bits
15:0 and ``EQ`` in bits 31:16) and a table of 16 waveforms. Waveform ``w`` has
START (in units of 16 samples) and LENGTH (1 to 4,096).

A start of waveform ``w`` on sample ``s0`` plays the samples ``s0 <= n <
s0 + LENGTH``, and ends early at the next start on the same channel. One pulse
is active per channel. For each played sample

``y(n) = sat16((EI*C(n) - EQ*S(n) + 2^14) >>> 15)``

where ``(EI, EQ)`` is envelope sample ``(16*START + n - s0) mod 4096`` and
``C``, ``S`` come from the channel's NCO. Every other sample is zero. Against
ideal ``C`` and ``S`` (``32767*cos`` and ``32767*sin`` of ``phi(n)``) the
output is within 5 LSB.

Starts come from PLAY instructions (on their sample) and from taken branches
(on sample 0 of ``W + 32``). Pulses can follow each other on consecutive words
at any offsets. A waveform table entry is read when its start is decoded, 12
cycles before its first word. A write accepted in cycle ``c`` is used by pulses
whose first word is in cycle ``c + 13`` or later, and not by pulses whose first
word is in cycle ``c + 12`` or earlier.

Result stream
-------------

Every result leaves on the AXI4-Stream port as one 128-bit record. A transfer
carries one record slot per tone: slot ``t`` is bits ``128t + 127`` to
``128t`` of ``o_res_tdata`` and is filled when bits ``16t + 15`` to ``16t`` of
``o_res_tkeep`` are ones. Unfilled slots have ``tkeep`` zero and ``tdata``
zero. ``o_res_tvalid`` is high while any slot is filled.

.. list-table:: Record layout
   :header-rows: 1

   * - Bits
     - Field
   * - 47:0
     - ``I``, signed
   * - 95:48
     - ``Q``, signed
   * - 111:96
     - Sequence number (window number of the tone, modulo 2^16)
   * - 115:112
     - Tone
   * - 116
     - State
   * - 117
     - Leakage flag
   * - 118
     - TRUNCATED
   * - 119
     - ABORTED
   * - 127:120
     - Zero

Records of one tone leave in window order. Order between tones is free. Each
tone has staging for 16 records. Once a transfer is offered it holds until
accepted, and records that arrive meanwhile wait for the next transfer. A
result that finds its tone's staging full is dropped and counted (DROP). While
``i_res_tready`` is high no result is dropped for a program whose
instructions are on time, because a tone then closes at most ``k + 9``
windows in ``k`` consecutive words and its records reach the staging at one
per cycle at most. This holds when ``i_res_tready`` has been high in every
cycle since the tone's staging was last empty. Nothing on the stream delays
the branch path.

Registers
---------

The AXI4-Lite port handles one write and one read at a time and answers each
with a registered response. A write is accepted in the cycle in which the later
of its AW and W handshakes completes. A write accepted in cycle ``A`` acts at
the end of that cycle and is answered in cycle ``A + 1``. A read whose AR
handshake completes in cycle ``R`` is answered in cycle ``R + 2``. It returns
the register as it stands in cycle ``R`` or ``R + 1``, so a write accepted in
cycle ``R`` may or may not be seen, and one accepted earlier is seen. The next
access of a direction is accepted in the cycle after the previous response of
that direction is taken, at the earliest, so the next write is accepted in
cycle ``A + 2`` at the earliest. The ready outputs of a direction are high
while it is free, so an access offered after the previous response is taken is
accepted in the cycle in which it is offered. WSTRB is ignored and every write
writes the whole register. Unmapped addresses, including those of absent tones,
channels and queues, and addresses that are not a multiple of 4 answer SLVERR,
and their reads return zero. Writes to read-only registers are ignored and
answered OKAY. Write-only registers read as zero, and bits outside a register's
fields read as zero.

Envelope reads and the envelope writes that commit a group are answered later,
within the bounds given in "Envelope window". While you take every response at
once, a write that waits behind a commit accepted in cycle ``A`` is therefore
accepted by cycle ``A + 34``, and a read that waits behind an envelope read
whose AR handshake completed in cycle ``R`` by cycle ``R + 38``.

Global registers
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00000
     - ID
     - RO
     - 0x45545143
     - Block identifier
   * - 0x00004
     - BUILD
     - RO
     - build
     - ``[7:0]`` N_LINES, ``[15:8]`` TONES_PER_LINE, ``[23:16]`` N_DRIVE,
       ``[27:24]`` minor and ``[31:28]`` major version, 0x11 for
       release 1.1
   * - 0x00008
     - CTRL
     - WO
     - 0
     - ``[0]`` START, ``[1]`` STOP; with both set only STOP acts
   * - 0x0000C
     - STATUS
     - RO
     - 0
     - ``[0]`` RUNNING, ``[1]`` STOPPING, ``[2]`` START_HELD
   * - 0x00010
     - ERROR
     - W1C
     - 0
     - Sticky errors, bit numbers below
   * - 0x00014
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per ERROR bit
   * - 0x00018
     - TIME_LO
     - RO
     - 0
     - Sample counter ``8*W`` bits 31:0; reading it captures bits 63:32
   * - 0x0001C
     - TIME_HI
     - RO
     - 0
     - Bits 63:32 captured by the last TIME_LO read
   * - 0x00020 + 4k
     - COUNT[k]
     - RO, write clears
     - 0
     - Saturating 32-bit counters, k below

.. list-table:: Sticky errors and counters
   :header-rows: 1

   * - ERROR bit
     - Name
     - Counter k
     - Raised by
   * - 0
     - LATE
     - 0
     - each late instruction
   * - 1
     - ILLEGAL
     - 5
     - each skipped or dropped instruction
   * - 2
     - QUEUE_FULL
     - none
     - each push refused because its queue was full
   * - 3
     - TIMEOUT
     - 1
     - each arm that timed out
   * - 4
     - OVERLAP
     - 4
     - each truncated window
   * - 5
     - COLLISION
     - 3
     - each channel and word on which a start was dropped
   * - 6
     - DROP
     - 2
     - each result dropped from the stream
   * - 7
     - ADC_GAP
     - 6
     - each line and running cycle with ADC ``tvalid`` low
   * - 8
     - DAC_STALL
     - 7
     - each channel and running cycle with DAC ``tready`` low

Events in one cycle add up, so two queues late in one cycle add two. Counters
and ERROR take an event within four cycles of it. A write that clears a counter
or an ERROR bit in cycle ``A`` keeps every event from cycle ``A`` on, and may
or may not keep those of cycles ``A - 4`` to ``A - 1``. ``o_irq`` is high, one
cycle behind ERROR, while ``ERROR & IRQ_ENABLE`` is not zero.

Discriminator settings
^^^^^^^^^^^^^^^^^^^^^^

Tone ``t`` has its settings at 0x01000 + 0x20*t. All reset to zero. Reads
return the shadow set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - SHIFT
     - RW
     - ``[4:0]`` right shift before saturation
   * - 0x04
     - COEF_A
     - RW
     - ``[17:0]`` signed coefficient A
   * - 0x08
     - COEF_B
     - RW
     - ``[17:0]`` signed coefficient B
   * - 0x0C, 0x10
     - THR0_LO, THR0_HI
     - RW
     - THR0 bits 31:0 and, in ``[15:0]``, bits 47:32
   * - 0x14, 0x18
     - THR1_LO, THR1_HI
     - RW
     - THR1, as THR0
   * - 0x1C
     - COMMIT
     - WO
     - Any write copies the shadow set to the live set

Branch table
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x02000
     - TBL_MASK
     - RW
     - Shadow MASK over the result vector
   * - 0x02004
     - TBL_VALUE
     - RW
     - Shadow VALUE
   * - 0x02008
     - TBL_ACT_ENABLE
     - RW
     - ``[15:0]`` shadow start enable per channel
   * - 0x0200C
     - TBL_ACT_WAVE_LO
     - RW
     - Waveform index of channel ``c`` (0 to 7) in bits ``4c+3:4c``
   * - 0x02010
     - TBL_ACT_WAVE_HI
     - RW
     - Channels 8 to 15, channel ``c`` in bits ``4(c-8)+3:4(c-8)``
   * - 0x02014
     - TBL_ENABLE
     - RW
     - ``[0]`` shadow entry enable
   * - 0x02018
     - TBL_COMMIT
     - WO
     - ``[5:0]`` entry index; copies the shadow into that entry
   * - 0x02800 + 0x20*e
     - entry ``e``
     - RO
     - Live entry ``e``, fields at the shadow's offsets 0x00 to 0x14

Every entry resets to zero, so it is disabled. The shadow and every entry keep
the fields of all 16 channels in both builds.

Queues
^^^^^^

Queue ``q`` has its registers at 0x04000 + 0x20*q. Tone ``t`` owns queue
``t`` and drive channel ``d`` owns queue ``16 + d``. Each queue has its own
push staging, so pushes to different queues may interleave.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00 to 0x0C
     - PUSH0 to PUSH3
     - WO
     - Push words 0 to 3; PUSH3 commits the instruction
   * - 0x10
     - LEVEL
     - RO
     - ``[8:0]`` instructions pushed and not yet issued
   * - 0x14
     - CLEAR
     - WO
     - Writing ``[0]`` = 1 discards every instruction not yet issued and any
       partial push. CLEAR neither ends a wait nor cancels a skip count, so
       the skip of an outcome that returns after the CLEAR, or a skip still
       owed, discards the next instructions that you push.

A PUSH3 to a full queue is dropped, answered with SLVERR, and sets QUEUE_FULL.
The push staging keeps its words after a PUSH3, so you can repeat a refused
PUSH3 alone. Reset, CLEAR and a STOP that ends a run set the staging to zero,
and a PUSH3 commits whatever the staging holds.

Waveform tables
^^^^^^^^^^^^^^^

Waveform ``w`` of channel ``d`` is at 0x06000 + 0x40*d + 4*w, RW, reset zero:
``[7:0]`` START in units of 16 samples and ``[27:16]`` LENGTH minus one.

Envelope window
^^^^^^^^^^^^^^^

Envelope sample ``k`` of channel ``d`` is at 0x80000 + 0x4000*d + 4*k, with
``EI`` in bits 15:0 and ``EQ`` in bits 31:16. The RAM holds eight samples per
word. Write the eight samples of an aligned group (``k = 8j`` to ``8j + 7``) in
ascending order, with no other envelope write in between. The writes of samples
``8j`` to ``8j + 6`` are staged and answered like any other register write.
The write of sample ``8j + 7`` commits the group to the RAM. A read returns the
sample as held in the RAM.

Each channel's RAM has two banks. Group ``j`` lies in bank ``j mod 2``.
Playback never waits for the RAM. A commit or a read therefore waits for a
cycle in which playback leaves the bank of its group free on its own channel,
for ``ENV_WAIT = 32`` cycles at most, and is placed in the first such cycle.
An access that finds no free cycle in that time is refused. It is answered
with SLVERR and has no effect.

.. list-table::
   :header-rows: 1

   * - Access
     - Can be placed in cycles
     - Placed in cycle ``P``
     - Refused
   * - Commit write accepted in cycle ``A``
     - ``A + 1`` to ``A + 32``
     - OKAY in cycle ``P + 1``, and the group is in the RAM
     - SLVERR in cycle ``A + 33``. The RAM and the staged samples are
       unchanged.
   * - Read whose AR handshake completes in cycle ``R``
     - ``R + 2`` to ``R + 33``
     - OKAY in cycle ``P + 4``, with the sample
     - SLVERR in cycle ``R + 34``, with zero data

Playback holds a bank only in the cycles in which it reads a group for a
pulse, so an access whose channel and bank meet no such cycle is placed in its
first cycle. Let ``T`` be the cycle of a pulse's first DAC word (the cycle in
which ``W`` reads the word of its first sample) and ``s`` its offset, and let
``G = 2*START`` be the first group of its waveform. The pulse reads groups
``G`` to ``G + ceil(LENGTH/8) - 1`` (modulo 512) of its channel, one a cycle.

.. list-table:: Group reads of a pulse whose first DAC word is in cycle ``T``
   :header-rows: 1

   * - Group
     - Bank
     - Read in cycle
   * - ``G``
     - 0
     - ``T - 10``, or ``T - 11`` when the channel's earlier pulse reads bank 0
       in cycle ``T - 10``
   * - ``G + i``, ``i >= 1``
     - ``i mod 2``
     - ``T - 10 + i``

The next start on the channel ends these reads. When it lies on word ``T + n``
at offset ``s2``, group ``G + n`` is read only if ``s2 > s``, and no later
group is read. For example, a pulse of LENGTH 64 that is not cut short holds
bank 0 in cycles ``T - 10``, ``T - 8``, ``T - 6`` and ``T - 4`` and bank 1 in
cycles ``T - 9``, ``T - 7``, ``T - 5`` and ``T - 3``. Because every pulse
begins in bank 0, pulses that start on consecutive words of a channel hold its
bank 0 in every cycle while the starts go on, and accesses to its even groups
are refused. Load envelopes between runs or between pulses.

A player places one access a cycle. Where a read and a commit of one channel
could both be placed in the same cycle, the read is placed first and the
commit waits for its next free cycle. Accesses to different channels never
wait for each other. A read and a commit can wait at the same time, and each keeps its
own bound. Because a refused commit keeps the staged samples, you can repeat
the write of sample ``8j + 7`` alone. Every access accepted while the block is
idle or stopping is placed.

When a commit accepted in cycle ``A`` is answered OKAY, every pulse whose first
word is in cycle ``A + 44`` or later plays the new group, and a pulse that
reads the group earlier gets the whole old or the whole new group. A read whose
AR handshake completes in or after the cycle in which the commit is answered
returns the new group.

STOP, START and the drain
-------------------------

STOP written in cycle ``A`` ends the run at the stop word, the word that ``W``
reads in cycle ``A + 2``.

* Every queue is flushed once, at the end of cycle ``A + 2``. Instructions not
  yet applied, partial pushes and outstanding skip counts are discarded, and a
  queue that waits on a WAIT_BRANCH stops waiting. Instructions issued up to
  cycle ``A + 1`` count as issued, so their LATE and ILLEGAL errors stand.
* Commands for words after the stop word never take effect, so a window that
  has not opened by then gives no result.
* Windows that would run past the stop word end ABORTED at its last
  sample.
* Outcomes whose hand-off cycle is ``A + 2`` or earlier are delivered. Every
  later outcome, action, timeout and collision is cancelled.
* A collision counts on the word of its starts, so none is counted for a word
  after the stop word, even for the starts of an outcome delivered by cycle
  ``A + 2``. A collision on the stop word itself is counted.
* Results of windows that closed by the stop word still come out on the stream.
* DAC words are zero from the word after the stop word.

The block then drains for 64 cycles, ``A + 3`` to ``A + 66``, with STATUS
showing STOPPING, and is idle from cycle ``A + 67``. Pushes accepted after the
STOP write are kept for the next run. They are issued during the drain and
while idle as described in "Issue and lead". The register port accepts at most
one write every two cycles, so the first write after STOP is accepted in cycle
``A + 2`` or later and its push is never flushed.

RUNNING in STATUS is high from the first pre-roll cycle to the stop cycle
``A + 2``, both included. The running cycles counted by ADC_GAP and DAC_STALL
are the cycles from ``W = 0`` to the stop cycle, both included. A STOP that
reaches the timebase during the pre-roll ends the run in the same way. Its stop
word is negative, so no command takes effect, no window opens and no pulse
plays.

START while running is ignored, except in the stop cycle. A START accepted in
the stop cycle or while stopping, up to cycle ``A + 65``, is held (STATUS
shows START_HELD) and is carried out when the drain ends, so the pre-roll
begins in cycle ``A + 67`` and ``W`` reads 0 in cycle ``A + 83``. A START
accepted in cycle ``A + 66``, the last drain cycle, is carried out as a START
while idle, so the pre-roll begins in cycle ``A + 68`` and START_HELD is not
shown. STOP while idle, in the stop cycle or while stopping is ignored, and a
held START stays held. A new run clears the window numbers and the result
vector. NCO settings, registers, counters and sticky errors are kept.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A push and an issue on one queue in one cycle
     - Both proceed. The pushed instruction can issue from the fourth cycle
       after its push.
   * - A push to a full queue
     - Dropped with SLVERR and QUEUE_FULL. The queue is full when it holds 256
       instructions in the cycle in which the PUSH3 is accepted, even if it
       issues one in that cycle.
   * - A push during the drain
     - Kept for the next run.
   * - STOP and commands already issued
     - Commands for words after the stop word are discarded.
   * - Two commands of one kind for one word from one queue (other than
       WINDOW)
     - The second issued is dropped with ILLEGAL.
   * - Window starts of one tone on different samples of one word
     - Each opens its window and gives its own result.
   * - Two WINDOWs of one tone on one sample
     - The second issued is dropped with ILLEGAL.
   * - A window start while the previous window of the tone is open
     - The previous window is truncated (OVERLAP).
   * - Feedback start and queue PLAY on one channel and word
     - Feedback wins, the PLAY is dropped (COLLISION).
   * - Two taken arms starting one channel on one word
     - The lower arm wins (COLLISION).
   * - Table commit and an evaluation
     - The evaluation sees the whole old or the whole new entry.
   * - Settings commit and a result
     - The result is judged by the whole old or the whole new set.
   * - Envelope access and playback on one bank
     - Playback goes first and the access waits for a free cycle. After
       ``ENV_WAIT`` cycles without one it is refused with SLVERR and has no
       effect. A pulse that reads a group being rewritten gets the old or the
       new group.
   * - Waveform table write and a start using it
     - See "Pulse player" for the cycles in which the old or the new entry is
       used.
   * - A stream stall and a branch decision
     - The branch is unaffected. Results wait in staging or are dropped and
       counted.
   * - STOP and START in one write
     - STOP acts.
   * - START during the drain
     - Held until the drain ends. In the last drain cycle it acts as a START
       while idle.
