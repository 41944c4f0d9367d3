Design review
=============

The plan was reviewed before design work by working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the latency and width budgets. A second round of cases came
from reading the plan and the requirements again. Each case below held for the
plan as first written. The table gives the fix that the specification and the
design carry now and the test that covers it. "No test yet" means that no test
in the suite exercises the case so far.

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
     - No test yet
   * - Back-to-back windows shorter than eight samples need several window
       starts in one word (4-sample windows at samples 800 and 804).
     - Serious
     - Not fixed. At most one window start per tone and word, and the second
       start is dropped with ILLEGAL. Listed as a known issue, because the
       requirements allow such windows.
     - No test yet
   * - A taken WAIT_BRANCH whose skip passes the head buffer left the
       instruction after the skip in RAM, so the next PLAY at the resume
       distance went late.
     - Serious
     - While waiting, the queue prefetches both continuations and the outcome
       only selects one.
     - No test yet
   * - The wait's sample offset was dropped, so a window closing in the wait's
       word but before its sample satisfied the wait with a stale state.
     - Serious
     - Results carry close word and offset, and a tone counts only for a close
       sample at or after the wait's sample.
     - No test yet
   * - STOP then START: a queue blocked on a wait hung, an aborted result
       satisfied an arm of the next run, and a window issued before STOP
       opened after it.
     - Serious
     - STOP flushes the queues once, discards commands for later words,
       cancels arms and closes open windows ABORTED. A 64-cycle drain follows,
       and a START during it is held.
     - No test yet
   * - Multi-word settings rewritten under traffic: a threshold written low
       half first was zero for results in between, and a table entry matched
       a new MASK with an old VALUE.
     - Serious
     - Shadow sets per tone and one shadow entry for the table, each copied
       whole by a single commit write.
     - No test yet
   * - All tones running back-to-back 8-sample windows made 16 records per
       cycle against a stream of one record per cycle, so records dropped with
       ``tready`` high.
     - Serious
     - One 128-bit record slot per tone in every transfer, ``tkeep`` marking
       the filled slots.
     - No test yet
   * - A one-port queue RAM lost a read slot to every push, so a queue issuing
       every word while software pushed went late after about 33
       instructions.
     - Serious
     - Queues use a one-read one-write RAM.
     - No test yet
   * - A feedback start met a running pulse that read bank 0 in the cycle in
       which the new pulse's word 0 was due, so the conditional pulse missed
       ``W + 32``.
     - Minor
     - A fixed early read slot for word 0 between start decode and the RAM
       address stage.
     - No test yet
   * - A SET_PHASE and a PLAY on word 16, the first word that a program may
       use, issued in cycles 0 and 1 after START, so the PLAY went late. The
       same happened to the second instruction after a branch outcome.
     - Serious
     - Queues issue while the block is idle, so a program pushed before START
       is issued in advance. After an outcome, the nth instruction is on time
       from word ``W + 35 + n``, and the specification publishes that rule.
     - No test yet
   * - Software writes STOP, pushes the next program and writes START without
       polling. A queue held in flush for the whole drain would have dropped
       the push silently.
     - Serious
     - The flush happens once, in the stop cycle, and takes partial pushes and
       skip counts with it. Later pushes are kept and issued from the first
       idle cycle.
     - No test yet
   * - Commands kept in per-kind lists inside every unit needed lists of about
       24 entries per kind to cover a queue running ``LEAD + AHEAD`` words
       ahead.
     - Minor
     - The issued-but-not-applied instructions stay in the queue (at most
       nine) and reach their unit exactly 15 cycles before their word, so the
       units need no lists. The behaviour at the ports is unchanged.
     - No test yet
