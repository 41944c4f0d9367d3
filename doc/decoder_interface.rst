Decoder interface specification
===============================

The decoder takes the readout results of one rotated surface-code patch of odd
distance ``D`` from the result streams of several Etamine-QCS blocks, decodes
the X and Z errors of the patch while the syndrome rounds arrive, and keeps the
Pauli frame of the data qubits. At the end of a session it gives the logical
outcome of the final data-qubit readout. It runs on the same 480 MHz clock and
synchronous active-low reset as the sequencer, and it connects to the
sequencer's result stream port as that port is specified in the interface
specification ("Result stream").

This page is what you see at the decoder's ports and registers. It is written
so that a testbench can predict every record, register and frame bit from it.

Builds
------

Both builds come from the top module ``etq_dec_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - ``D`` (code distance)
     - 7
     - 3
   * - ``N_SRC`` (result-stream inputs)
     - 7
     - 5
   * - ``N_SLOTS`` (record slots per input)
     - 16
     - 4
   * - Data qubits ``N_DATA = D*D``
     - 49
     - 9
   * - Stabilizers of each type ``V = (D*D - 1)/2``
     - 24
     - 4
   * - Code qubits ``N_QUBITS = 2*D*D - 1``
     - 97
     - 17
   * - Window rows ``2D``
     - 14
     - 6

A small build input takes the stream of a small sequencer build, and a large
build input that of a large one.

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
     - Clock, 480 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 20-bit address, 32-bit data, with the same signals
       and names as the sequencer's
   * - ``i_src_tdata``
     - in
     - ``N_SRC`` x ``128*N_SLOTS``
     - Record slots of each input, slot ``t`` of input ``s`` in bits
       ``128t + 127`` to ``128t`` of ``i_src_tdata[s]``
   * - ``i_src_tkeep``
     - in
     - ``N_SRC`` x ``16*N_SLOTS``
     - Slot ``t`` of input ``s`` is filled when bit ``16t`` of
       ``i_src_tkeep[s]`` is one
   * - ``i_src_tvalid``
     - in
     - ``N_SRC``
     - Transfer offered on each input
   * - ``o_src_tready``
     - out
     - ``N_SRC``
     - Transfer taken on each input
   * - ``o_rec_tdata``
     - out
     - 128
     - Decoder record
   * - ``o_rec_tvalid``, ``i_rec_tready``
     - 
     - 1 each
     - AXI4-Stream handshake of the record port
   * - ``o_rec_tlast``
     - out
     - 1
     - High with every record
   * - ``o_irq``
     - out
     - 1
     - Interrupt, high while any enabled sticky error is set

``o_src_tready`` is low in reset and in the first cycle after reset, and high
in every other cycle, so the decoder never stalls a sequencer stream. The
decoder reads three fields of a record in the sequencer's layout: the sequence
number (bits 111:96), the state (bit 116) and ABORTED (bit 119). It ignores
the tone field and the other keep bits of a slot.

Code layout
-----------

Data qubit ``(row, col)``, with ``0 <= row, col < D``, has index
``q = row*D + col``. A plaquette ``(pr, pc)``, with ``0 <= pr, pc <= D``,
covers the data qubits ``(pr-1, pc-1)``, ``(pr-1, pc)``, ``(pr, pc-1)`` and
``(pr, pc)`` that exist. It measures Z when ``pr`` and ``pc`` have the same
parity and X otherwise. Z plaquettes exist for ``1 <= pr <= D-1`` and X
plaquettes for ``1 <= pc <= D-1``, so the weight-two X stabilizers lie on the
top and bottom edges and the weight-two Z stabilizers on the left and right
edges. Stabilizer ``k`` of a type is the ``k``-th plaquette of that type in
row-major order of ``(pr, pc)``. The types are numbered X = 0 and Z = 1.

The logical Z operator acts on data row 0 (``q < D``) and the logical X
operator on data column 0 (``q mod D = 0``).

For ``D = 3`` the layout is as follows, with data qubits as numbers and the
stabilizers named by type and index:

::

             X0
        0 --------- 1 --------- 2
        |    Z0     |    X1     |   Z1
        3 --------- 4 --------- 5
    Z2  |    X2     |    Z3     |
        6 --------- 7 --------- 8
                          X3

    X0 = {0, 1}        Z0 = {0, 1, 3, 4}
    X1 = {1, 2, 4, 5}  Z1 = {2, 5}
    X2 = {3, 4, 6, 7}  Z2 = {3, 6}
    X3 = {7, 8}        Z3 = {4, 5, 7, 8}

This is the layout of stim's generated rotated memory circuits, with data
qubit ``(row, col)`` at coordinate ``(2col + 1, 2row + 1)`` and plaquette
``(pr, pc)`` at ``(2pc, 2pr)``.

The qubit map numbers the code qubits as follows: data qubit ``q`` is map
entry ``q``, X stabilizer ``k`` is entry ``N_DATA + k`` and Z stabilizer ``k``
is entry ``N_DATA + V + k``.

Sessions
--------

You set up a session while the decoder is idle. Write the qubit map, CONFIG
(the basis), N_ROUNDS, ROUND_TIMEOUT and DECODE_LIMIT, then write START to
CTRL, then start the sequencer programs. The basis selects a Z memory
(BASIS = 1) or an X memory (BASIS = 0). The stabilizer type equal to the basis
is called the basis type and the other one the other type.

Each ancilla measures once per round. ``N_ROUNDS`` gives the number of
ancilla rounds, after which every data qubit is measured once in the basis.
With ``N_ROUNDS = 0`` the session runs until STOP and has no data readout.

START is taken only while no session runs or stops. It increments the session
number, clears the frames, the round state, the data buffer, the detector-row
FIFOs and both engines, and opens the inputs. A START whose write is accepted
in cycle ``A`` takes every record transferred in cycle ``A + 3`` or later.
Records transferred in cycles ``A + 1`` and ``A + 2`` may or may not be taken.
Outside a session every record is ignored and nothing is counted.

A session ends in one of three ways:

* Normally, when every ancilla round is complete, the data row is complete and
  each type is finished. A type is finished when its last decode has
  committed, or when it has no detector rows in the session.
* By STOP. A STOP whose write is accepted in cycle ``A`` ignores every record
  transferred in cycle ``A + 3`` or later. No new decode starts, and a decode
  in progress runs to its commit. Detector rows not yet decoded are discarded.
  The end record carries STOPPED.
* By BACKLOG, when a completing round finds a detector-row FIFO full. The
  session stops as for STOP, the rows of that round are discarded, and the end
  record carries BACKLOG instead of STOPPED, or both when the BACKLOG follows a
  STOP. That round still counts as completed in ROUNDS, and it is the
  session's last completed round. Records
  transferred after the record that completed it are ignored and nothing is
  counted for them, and no timeout is raised after it.

When a session ends, its end record is formed and the decoder becomes idle.
STOP while idle has no effect. While a session runs or stops, writes to
CONFIG, N_ROUNDS, ROUND_TIMEOUT, DECODE_LIMIT and the map are ignored and
answered SLVERR.

Records and rounds
------------------

Map entry ``q`` names the input (SOURCE) and slot (SLOT) whose records belong
to code qubit ``q``, and a sequence number SEQ. A qubit takes the record of its
slot in every transfer that has that slot filled. An unmapped qubit, or one
whose SOURCE is ``N_SRC`` or more or whose SLOT is ``N_SLOTS`` or more, takes
nothing. Several qubits may name the same slot. A record's offset is its
sequence number minus SEQ, modulo 2^16.

Data records
^^^^^^^^^^^^

A data qubit takes only the record whose offset is 0, which is its readout at
the end of the session. Every other record of its slot is ignored and nothing
is counted, so a reset measurement or an earlier readout on the same tone does
no harm. Data records are taken at any time in a session with
``N_ROUNDS > 0``, also before the ancilla rounds end, and never in a session
with ``N_ROUNDS = 0``.

* The first data record sets the qubit's data bit to its state. With ABORTED
  set the bit reads 0 and MISSING is counted once, and the bit counts as
  arrived.
* A data record for a qubit whose bit has already arrived counts DUPLICATE and
  is ignored.
* A data record for a qubit whose bit was filled at a timeout counts STALE and
  is ignored.

The data row is complete when every data bit has arrived, or when
``ROUND_TIMEOUT`` cycles have passed since its timer started. The timer starts
with the first data record of the session or when the last ancilla round
completes, whichever comes first. At the timeout every missing data bit reads
0 and counts MISSING once, and TIMEOUT is raised.

Ancilla records
^^^^^^^^^^^^^^^

An ancilla's record of round ``r`` has offset ``r`` modulo 2^16. The decoder
assembles up to four rounds at a time, from the oldest incomplete round
``R0`` to ``R0 + 3``. It reads the offset as the round ``r`` nearest to
``R0``, that is ``r = R0 + delta``, where ``delta`` is ``offset - R0``
modulo 2^16 read as a signed 16-bit number. Records transferred in one cycle
are judged together, against the rounds as they stood before that cycle. Each
record is then handled by the first rule that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - ``r < 0``, a record before the ancilla's first round
     - Ignored, nothing counted
   * - ``N_ROUNDS > 0`` and ``r >= N_ROUNDS``
     - Ignored, nothing counted
   * - ``r < R0``, a round that is already complete or filled
     - Dropped, STALE counted
   * - ``r > R0 + 3``
     - Dropped, EARLY counted
   * - The ancilla's bit of round ``r`` has already arrived or been filled
     - Ignored, DUPLICATE counted
   * - Otherwise
     - Placed. With ABORTED set the bit is filled and MISSING is counted
       once.

The records of one tone arrive in window order. A record placed for round
``r`` therefore also fills every earlier round in assembly in which that
ancilla's bit is still missing, because those records were lost upstream. Each
such bit counts MISSING once. A filled bit takes the ancilla's bit of the
round before (its value after any fill of that round), and 0 in round 0.

A round's timer starts when the first record of that round or of any later
round is placed or filled by ABORTED. The oldest incomplete round is filled
when ``ROUND_TIMEOUT`` cycles have passed since its timer started. Every
missing bit takes its fill value and counts MISSING once, and TIMEOUT is raised
once per filled round. Rounds are filled oldest first, at most one per cycle.
With ``ROUND_TIMEOUT = 0`` nothing times out. The time from START to the
first records never counts, so ``ROUND_TIMEOUT`` only has to cover the skew
between sources and a source that delivers nothing.

The timeout is exact to within eight cycles. A record that reaches the inputs
no later than ``ROUND_TIMEOUT - 8`` cycles after the record that started the
timer is always placed, and one that reaches them ``ROUND_TIMEOUT + 8`` cycles
or more after it finds its round filled and counts STALE. The same holds for
data records and the data row's timer.

A round is complete when every ancilla bit of it has arrived or been filled.
Rounds complete in order. ROUNDS counts the completed ancilla rounds of the
session.

Detector rows
^^^^^^^^^^^^^

Let ``m(k, r)`` be the bit of ancilla ``k`` in round ``r``, with
``m(k, -1) = 0``.

* The basis type gives a detector row for every round ``r`` from 0 to
  ``N_ROUNDS - 1``, with ``det(k, r) = m(k, r) xor m(k, r - 1)``, and a final
  row once the last ancilla round and the data row are both complete. The
  final row's bit ``k`` is the parity of the data bits over stabilizer ``k``'s
  support, xor ``m(k, N_ROUNDS - 1)``. The final row is the basis type's last
  row and has round number ``N_ROUNDS``.
* The other type gives detector rows for rounds 1 to ``N_ROUNDS - 1`` only,
  because round 0 is its reference. Its last row is that of round
  ``N_ROUNDS - 1``. With ``N_ROUNDS = 1`` it has no detector rows.

The round number of a detector row is the round ``r`` above. Each type has a
FIFO of ``2D`` detector rows between the round buffer and its engine.

Window decode
-------------

Each type has an engine that decodes a window of up to ``2D`` detector rows,
row 0 being the oldest. The engine loads rows from its FIFO. A decode starts
when ``2D`` rows are loaded, or when the type's last row of the session is
loaded. That last decode commits all its rows, and every other decode commits
the lowest ``D`` rows and then slides.

The decoding graph
^^^^^^^^^^^^^^^^^^

The graph of type ``T`` has a vertex ``(r, k)`` for every loaded row ``r`` and
stabilizer ``k`` of type ``T``, and one boundary vertex ``B``. Every edge has
weight one. A vertex has up to six directions, in this order:

.. list-table::
   :header-rows: 1

   * - Direction
     - Data qubit
     - Far end
   * - NW
     - ``(pr-1, pc-1)``
     - Plaquette ``(pr-1, pc-1)``, else ``B``
   * - NE
     - ``(pr-1, pc)``
     - Plaquette ``(pr-1, pc+1)``, else ``B``
   * - SW
     - ``(pr, pc-1)``
     - Plaquette ``(pr+1, pc-1)``, else ``B``
   * - SE
     - ``(pr, pc)``
     - Plaquette ``(pr+1, pc+1)``, else ``B``
   * - UP
     - none
     - Vertex ``(r-1, k)``
   * - DOWN
     - none
     - Vertex ``(r+1, k)``

A space direction exists when its data qubit exists, and its edge goes to the
diagonal plaquette of the same type when that plaquette exists, or to ``B``
otherwise. Every data qubit thus gives one space edge per row in each type's
graph. A time edge joins a vertex to the same stabilizer in the next loaded
row. Row 0 of a decode has no UP edge and the top loaded row no DOWN edge,
with two exceptions for the other type only: the session's first detector row
has an UP edge to ``B`` and the session's last detector row a DOWN edge to
``B``, because a measurement error in the reference round or in the last round
flips one detector only. The basis type has no such edges. This is the
phenomenological noise model. Circuit-level hook edges are not modelled.

Fixed points
^^^^^^^^^^^^

The decode is defined by fixed points, so a model predicts every correction
without knowing cycle counts.

#. Load. The defect of vertex ``(r, k)`` is its detector bit. Row 0 also takes
   the toggles carried from the previous commit of the session. Every edge's
   growth is 0.
#. Flood. Each vertex holds a key ``(label, dist)``, starting at
   ``(id, 0)`` with ``id = 1 + r*V + k``. ``B`` holds ``(0, 0)``. In every
   step each vertex takes the least key, in lexicographic order, of its start
   key and ``(label(w), dist(w) + 1)`` over every neighbour ``w`` joined by a
   fully grown edge. At the fixed point each cluster's label is its least id,
   or 0 when it holds ``B``, and each vertex's dist is its breadth-first
   distance from its root.
#. Tree. A vertex's parent is the far end of the first direction, in the
   order of the table above, whose edge is fully grown and whose far end has
   the same label and ``dist - 1``. Roots have no parent.
#. Parity. Each vertex's subtree parity is its defect xor the subtree
   parities of its children. A cluster is odd when its root's subtree parity
   is 1 and its label is not 0, and every vertex of the cluster then has the
   odd bit.
#. Grow. If no vertex is odd, the decode goes on to the peel. Otherwise every
   edge that is not fully grown grows by ``odd(u) + odd(w)``, with
   ``odd(B) = 0``, and saturates at 2, which is fully grown. The decode then
   returns to the flood, which continues from the current keys.
#. Peel. The edge from each vertex to its parent is in the correction when
   the vertex's subtree parity is 1.

An odd cluster always reaches ``B`` within ``D + 1`` growth steps.

Commit and slide
^^^^^^^^^^^^^^^^

A decode commits rows 0 to ``C - 1``, where ``C = D``, or all loaded rows on
the last decode.

* Every space edge of the correction in a committed row flips the frame bit of
  its data qubit. The flips of one commit are the xor over its rows.
* A time edge of the correction between rows ``C - 1`` and ``C`` toggles the
  defect of row ``C``, which becomes row 0 of the next window.
* Time edges between committed rows and edges to ``B`` in time change
  nothing.

The window then moves down by ``C`` rows in one step. The rows above keep their
detector bits, every growth and key clears, and loading continues. After a
slide ``D`` rows remain, so the next decode starts when ``D`` more rows arrive
or the type's last row arrives.

Decode limit
^^^^^^^^^^^^

A decode counts its cycles from its start. If the count reaches a non-zero
DECODE_LIMIT before the peel, the decode ends with OVERRUN. It commits no
correction (no frame flips and no toggles), its commit record carries OVERRUN,
and the window slides as usual. Every decode takes at least eight cycles, so
a DECODE_LIMIT from 1 to 8 overruns every decode. With DECODE_LIMIT = 0 there
is no limit.

Frames and outcome
------------------

The frame of type ``T`` holds the xor of the flips of every commit of type
``T`` in the session, so the X engine's flips are in FRAME_X. The frames clear
at START and keep their values after the session ends.

The logical outcome of a session that ended normally is the parity of the data
bits over the support of the basis logical operator, xor the parity of the
basis type's frame over the same support.

Records
-------

The decoder gives one commit record for every decode and one end record for
every session, each a 128-bit transfer with ``o_rec_tlast`` high. The commit
records of one type leave in decode order. Order between the types is free.
The end record of a session follows every commit record of that session.

.. list-table:: Commit record
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Kind, 1
   * - 2
     - Type, 0 for X and 1 for Z
   * - 3
     - OVERRUN
   * - 4
     - Logical flip, the parity of this commit's flips over the logical
       support of the same type (row 0 for Z, column 0 for X)
   * - 5
     - Last decode of the type in the session
   * - 7:6
     - Zero
   * - 31:8
     - First round, the round number of committed row 0
   * - 55:32
     - Last round, the round number of the highest committed row
   * - 63:56
     - Session number
   * - 127:64
     - Flips, bit ``64 + q`` for data qubit ``q``, zero above ``N_DATA``

.. list-table:: End record
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Kind, 2
   * - 2
     - Outcome valid, set when the session ended normally
   * - 3
     - Logical outcome
   * - 4
     - Data parity over the basis logical support
   * - 5
     - Frame parity of the basis type's frame over that support
   * - 6
     - Basis
   * - 7
     - Zero
   * - 31:8
     - Ancilla rounds completed
   * - 47:32
     - Session flags, below
   * - 55:48
     - Session number
   * - 127:56
     - Zero

The logical outcome, the data parity and the frame parity read 0 when the
outcome is not valid. A session flag is set when at least one such event
happened in the session before its end record was formed.

.. list-table:: Session flags
   :header-rows: 1

   * - Bit
     - Flag
   * - 0
     - STALE
   * - 1
     - EARLY
   * - 2
     - DUPLICATE
   * - 3
     - MISSING
   * - 4
     - TIMEOUT
   * - 5
     - BACKLOG
   * - 6
     - OVERRUN
   * - 7
     - STOPPED
   * - 8
     - DROP

The output staging holds eight records, the one offered on the port included.
A record that finds it full is dropped and counted (DROP). The frames and the
outcome registers stay exact whatever the record port does, and nothing on the
port delays decoding. ``o_rec_tvalid`` and ``o_rec_tdata`` hold until
accepted.

Registers
---------

The AXI4-Lite port has the same timing and rules as the sequencer's, given in
the interface specification ("Registers"). Unmapped addresses, map entries at
``N_QUBITS`` and above, and addresses that are not a multiple of 4 answer
SLVERR and read zero. Writes to read-only registers are ignored and answered
OKAY, and CTRL reads as zero. WSTRB is ignored. Every register keeps only the
fields below, and its other bits read zero.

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
     - 0x45545144
     - Block identifier
   * - 0x00004
     - BUILD
     - RO
     - build
     - ``[7:0]`` D, ``[15:8]`` N_SRC, ``[23:16]`` N_SLOTS, ``[27:24]`` minor
       and ``[31:28]`` major version, 0x11 for release 1.1
   * - 0x00008
     - CTRL
     - WO
     - 0
     - ``[0]`` START, ``[1]`` STOP; with both set only STOP acts
   * - 0x0000C
     - STATUS
     - RO
     - 0
     - ``[0]`` RUNNING, ``[1]`` STOPPING, ``[2]`` X engine busy, ``[3]`` Z
       engine busy, ``[4]`` OUTCOME_VALID and ``[5]`` OUTCOME of the last
       ended session, kept through START until the next end
   * - 0x00010
     - ERROR
     - W1C
     - 0
     - Sticky errors, below
   * - 0x00014
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per ERROR bit
   * - 0x00018
     - CONFIG
     - RW, idle only
     - 0
     - ``[0]`` BASIS, 1 for a Z memory
   * - 0x0001C
     - N_ROUNDS
     - RW, idle only
     - 0
     - ``[23:0]`` ancilla rounds, 0 until STOP
   * - 0x00020
     - ROUND_TIMEOUT
     - RW, idle only
     - 0
     - ``[23:0]`` cycles, 0 never times out
   * - 0x00024
     - DECODE_LIMIT
     - RW, idle only
     - 0
     - ``[15:0]`` cycles, 0 no limit
   * - 0x00028
     - ROUNDS
     - RO
     - 0
     - ``[23:0]`` ancilla rounds completed in the current or last session
   * - 0x0002C
     - SESSION
     - RO
     - 0
     - ``[7:0]`` session number, 1 for the first session after reset
   * - 0x00040 + 4i
     - COUNT[i]
     - RO, write clears
     - 0
     - Saturating 32-bit counters, below
   * - 0x00080, 0x00084
     - FRAME_X[0], FRAME_X[1]
     - RO
     - 0
     - X frame, data qubit ``q`` at bit ``q`` of bits 63:0
   * - 0x00090, 0x00094
     - FRAME_Z[0], FRAME_Z[1]
     - RO
     - 0
     - Z frame
   * - 0x01000 + 4q
     - MAP[q]
     - RW, idle only
     - 0
     - ``[15:0]`` SEQ, ``[19:16]`` SLOT, ``[22:20]`` SOURCE, ``[31]``
       MAPPED

"Idle only" means that a write while a session runs or stops is ignored and
answered SLVERR.

.. list-table:: Sticky errors and counters
   :header-rows: 1

   * - ERROR bit
     - Name
     - Counter i
     - Raised by
   * - 0
     - STALE
     - 0
     - each record counted STALE
   * - 1
     - EARLY
     - 1
     - each record counted EARLY
   * - 2
     - DUPLICATE
     - 2
     - each record counted DUPLICATE
   * - 3
     - TIMEOUT
     - none
     - each timeout fill of a round or of the data row
   * - 4
     - BACKLOG
     - none
     - a session stopped by a full FIFO
   * - 5
     - OVERRUN
     - 4
     - each decode that reached DECODE_LIMIT
   * - 6
     - DROP
     - 5
     - each record dropped at the output staging
   * - 7
     - END
     - none
     - each end record formed
   * - none
     - MISSING
     - 3
     - each bit filled (ABORTED, a lost record, or a timeout); no sticky
       error
   * - none
     - DECODES
     - 6
     - each commit record formed

``o_irq`` is high while any ERROR bit is set whose IRQ_ENABLE bit is set.
Counters count from reset across sessions, and neither they nor the sticky
errors clear at START. Reads of the counters, ERROR, STATUS, ROUNDS and the
frames are exact once no record has been transferred and no CTRL write accepted
for 64 cycles, and neither engine is busy. After a STOP, STATUS shows STOPPING
for a few cycles even when nothing is left to decode.

Reset
-----

A reset of the decoder returns every register, counter and sticky error to
its reset value and ends any session without an end record. While ``i_rst_n``
is low no port accepts or offers a transfer: ``o_src_tready``, the AXI4-Lite
ready and valid outputs, ``o_rec_tvalid`` and ``o_irq`` are low. As in the
sequencer, an access offered in the first cycle after reset, a START among
them, is accepted one cycle later.

A sequencer holds an offered transfer until it is accepted and stages further
records, so the records of a decoder reset period arrive after the reset. They
arrive outside a session and are ignored. In the next session the per-qubit
sequence numbers classify whatever is still in flight.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Decoded output against the transaction model
     - Every commit record, frame bit and logical outcome exact, at error
       rates from 0 to 3%
   * - Throughput
     - One syndrome round every 480 cycles sustained at ``D = 7`` and an error
       rate of 1%, over at least 1,000 rounds, with no BACKLOG
   * - Latency
     - The end record within 256 cycles of the last data-qubit record, in at
       least 99% of sessions at an error rate of 0.1%, ``D = 7``
   * - Clock
     - 480 MHz at the ASAP7 slow corner, slack 0 ps or more, both builds
