Known issues
============

This list holds every failing test, missed target, feature not yet built and
weakness found so far, each with its reason. Tests that fail stay in the
suite and are named in ``dv/tests/known_failures.txt``, which lets
``make test`` report them without failing.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and state
   * - Small-cell identification and tracking
     - ``ozk_bin_fit`` is built and passes its own test (``make
       test-bin_fit_unit``) but is not wired into ``ozk_dpd``. The Small-cell
       IDENTIFY and TRACK are refused with ``ERR_REFUSED_WRITE`` in phase FIT.
   * - Bin-fit tracking step
     - The per-node update divides by the AM/AM slope. "Memoryless Polynomial
       Adaptive Predistortion", section 3, multiplies the gradient by the slope
       of the amplifier characteristic. The update must be changed to the
       paper's form before the Small-cell tracking is used.
   * - ILC abort at the top level
     - ``ozk_ilc`` has an abort input, but the top ties it low. An ABORT
       therefore waits for the running pass to end, which is bounded by the
       pass length and the engine's 256-clock stream watchdog.
   * - Live verification on a noisy observation receiver
     - TRACK scores the live set and the candidate on two single live
       captures. At 20 dB observation SNR and with different load on the two
       segments the margin cannot separate them (second design-review table).
       Pooled interleaved segments with the noise energy subtracted are not
       built.
   * - Peak amplitude of a verified set
     - A set verified at low drive can replace one verified at full drive
       (second design-review table). Storing the verified peak and refusing a
       lower one is not built.
   * - Correlator column scaling
     - The column shift is fixed at 2^p, with no register. Columns saturate
       for signals with peaks above about 0.7 of full scale, which the
       correlator counts.
   * - Top-level tests of the corner cases, tracking and the 20 dB SNR target
     - The estimators and checks pass their unit tests (``make
       test-observation_unit test-observation_align``) and IDENTIFY runs the
       estimate at the top level, but the identification tests program the
       alignment from the plant. The corner cases of the requirements, the
       20 dB observation SNR case with L = 64, tracking through PA drift and
       the second design-review cases have no top-level test yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason and state
   * - ``identify_abort``
     - ABORT in every phase and the busy refusal pass, but in the ownership
       sequence an APB LUT write answers PSLVERR where the test expects it
       to be accepted, and a loaded LUT node changes after a timer job and a
       commanded TRACK. Not yet analysed.

Checks that fail or do not run
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason and state
   * - ``make formal``, peak-limit proof
     - The induction step of ``formal-peak_limiter`` did not finish within
       1,200 s with bitwuzla, yices or abc pdr. Its base case passes at depth
       4. The same property holds in ``make test-formal_sva`` over 2,000,000
       random clocks. ``make formal`` is therefore not part of CI yet.
   * - Peak-limit property through yosys
     - Yosys ``read_slang`` drops the RTL's own concurrent assertions that use
       ``|->``, so the proofs check only the properties in the formal wrappers.
   * - ``make synth`` at full size
     - One ``ozk_actuator`` with 12 branches synthesizes to 972,538 cells
       (hierarchical, area mapping) with a worst setup slack of +1,627.5 ps at
       the slow corner. The run takes over an hour. The full Macro build has
       not been synthesized, and ``make pnr`` has not been run.
   * - Size of the flip-flop LUTs and the correlator
     - Nearly all of the actuator's cells are the flip-flop LUTs the
       architecture calls for. A generic Yosys synthesis of one correlator
       lane gave about 9,200 gates, about half a million for the 64 lanes.
       Layout of the full design is not expected to be feasible in the
       reference flow without reduced sizes.

   * - Surviving mutants of the observation unit, registers and sequencer
     - Their rows (M21 to M29) are drawn and were run once. M23 (slip
       threshold normalization one bit off), M27 (chain DISCARD bit taken
       without its byte strobe), M28 (sequencer decision start held high) and
       M29 (H^H u* read from the wrong PLAY buffer) survive their unit tests,
       so these three units' shares have not joined CI. Each needs a test
       that catches it.
   * - CI run time
     - ``.ci/run`` took about 19 minutes for ``make test`` alone in a fresh
       clone on 8 cores, against the ten-minute aim, because the two
       top-level testbenches each take several minutes to build.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Detail
   * - Pipeline stage rule
     - Several single stages hold one add wider than 32 bits (the exact
       actuator sums, 48-bit accumulators in the correlator and observation
       unit, 45-bit bin-fit sums), and the slip decision still has 32x16
       multiplies and leading-one shifts in one stage. Only the actuator has
       been timed.
   * - Condition estimate
     - On the solver's test matrices the pivot-ratio estimate runs 6 to 55
       times below the true condition number, not the two to three orders of
       magnitude the plan expected. The limit register's reset value may be
       too high for narrowband signals.
   * - Residual fractional-delay error
     - The refined delay estimate is within 0.0013 samples at worst, inside
       the 0.005-sample test limit but above the 0.001-sample bias the plan
       aims at, because the Farrow taps are rounded to Q2.13.
   * - Slip check coverage
     - Live captures are not slip-checked, the last 32 samples of a
       repetition are checked only through the next repetition, and the
       half-sample pattern case has no directed test.
   * - Delay search time
     - The search reads one word at a time, about 36,000 clocks for a
       256-lag window. The identification budget assumes 15,000 clocks for
       the search, refinement and gain estimate.
