Budgets
-------

The targets are fixed by the requirements. The derivations below show why
the design can meet them; the measured figures are in
``doc/verification.rst`` with the make target that measured each.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Target
     - Limit
     - Derivation
   * - Last sample of an integration to the first sample correlated with
       the updated NCO words, 96 channels dumping in one sample
     - 1,200 cycles
     - 12 (dump window of one frame) + 95 x 8 (loop interval) + 150 (loop
       latency) + 12 (wait for the channel's slot) + 12 (the next sample) =
       946 cycles. The code NCO runs at the prompt's phase, so the new code
       rate acts on every tap from the sample after the merge.
   * - One full GPS C/A search, 2,046 phases x 41 bins, 1 ms x 10
     - 1,920,000 cycles
     - 2 passes x 41 bins x 20,460 replayed samples = 1,677,720 cycles,
       leaving 242,280 for reloads, pipeline fill, the peak scan and the
       refinement replay at 250 Hz either side of the best bin (about 41,000
       cycles)
   * - Measurement record in memory after the epoch, 200-cycle write latency
     - 4,800 cycles
     - 392 beats in 25 bursts of 16 beats (one of 8), at most 8 outstanding:
       about 392 cycles of data and 200 cycles of latency per group of 8
       bursts, about 1,000 cycles in all, plus up to 216 cycles for dump
       bursts already issued
   * - Fixed-point PLL phase-error deviation at 35 dB-Hz
     - within 5% of double precision
     - Unit-level closed-loop run with identical noise
   * - Acquisition at 40 dB-Hz
     - 19 of 20 trials
     - Phase within half a chip and frequency within 250 Hz after the
       refinement replay
