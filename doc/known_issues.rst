Known issues
============

This list holds the tests that fail, the targets that are not met, the
features that are not built yet and the weaknesses that are known. Each line
gives the reason. Tests that are expected to fail are also listed, one per
line, in ``dv/known_failures.txt``, which ``make test`` reads so that they are
reported as known failures and do not fail the run.

Requirements not met
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Two window starts of one tone in one word (``test_short_windows_in_one_word``
       fails)
     - The requirements allow windows of any length to start on any sample and
       follow each other back to back, so two 4-sample windows at samples 800
       and 804 should give two results. The design opens at most one window
       per tone and word and drops the second start with ILLEGAL, because each
       tone has two accumulation lanes and two discriminators.
   * - Two commands of one kind for one word from one queue
     - Two PLAYs or two SET_PHASEs of one channel within one word (such as two
       virtual Z gates at samples 803 and 806) are not possible. The second is
       dropped with ILLEGAL, for the same reason as above.
   * - Samples 0 to 127 of a run
     - Commands need 16 words of notice and the timebase starts at word 0 on
       START, so the first instruction of a program must be on word 16 or
       later.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Setup timing at 480 MHz (``make synth``)
     - The mixer's first product stage misses the 2,083 ps clock by 176 ps in
       the large build and 116 ps in the small one, on 78 and 28 endpoints.
       Every other path meets. Each ADC sample bit feeds four byte products
       for the cosine and four for the sine, and reaching them takes about
       500 ps. The fix is a second copy of the sample register for the sine
       products, which needs a second sample port on the mixer. Two rounds
       of retiming took the worst slack from -4,510 ps to -176 ps.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Envelope access during dense playback
     - Word 0 of every pulse lies in bank 0. While pulses start on every word,
       an envelope access to an even group waits until the starts pause, and
       the register port waits behind it. Waits of over 400 cycles were seen
       in the player's testbench.
   * - State near a threshold
     - The NCO is specified to within 2 LSB, so the state of a result whose
       projection lies within the band given in the specification cannot be
       predicted. Tests keep their projections outside it.
   * - Player arithmetic below the output tolerance
     - The DAC output is checked within the specification's 5 LSB against the
       ideal carrier, so an arithmetic fault of a few LSB in the player's sum
       passes every test. Mutant m45 is such a fault and is waived.
   * - NCO storage for STOP
     - Each NCO keeps a short history of frequency and phase settings so that
       commands for words after the stop word can be undone, about 500 to
       1,000 flops per NCO.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Line and branch coverage (``make coverage``)
     - Not written yet.
   * - Formal proofs (``make formal``)
     - Not written yet.
   * - Layout (``make pnr``), equivalence of the routed netlists and the
       gate-level test from X
     - Not written yet.
