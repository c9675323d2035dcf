Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below was shown with a concrete
failing case, and the plan was fixed before the RTL was written. A second
reading of the plan against the requirements added the cases in the second
table. The last column names the test or run that covers each case, or says
that it is not built yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test
   * - Averaged capture decides a repetition after the next one has read the
       committed sum, so samples accumulate onto a rejected repetition
     - high
     - Repetitions start on a word boundary with a 16-clock gap
     - ``make test-observation_unit`` (averaged captures sample by sample, overrange on the last pair of a repetition), ``make test-identify_average`` at the top level
   * - Live capture applies the loop delay twice, so a linearized chain reads
       about +3 dB NMSE and every candidate is rolled back
     - high
     - Read offset and lane swap apply in averaged mode only, live mode
       applies them at capture
     - ``make test-observation_unit`` (live stream alignment), ``make test-identify_average`` (averaged path with D = 94 and 95), ``make test-monitor_delay`` (MONITOR with D = 94 and 95)
   * - A three-point parabolic fit of the fractional delay is biased (0.272
       for a true 0.30), an alignment floor of -35.7 dB
     - high
     - Refinement through the Farrow at delta -/+ 1/4 and a second fit
     - ``make test-observation_align`` (fraction swept over [0, 1) in 0.05 steps, worst 0.0009 samples), ``make test-identify_align_sweep`` at the top level (worst 0.0020 samples), ``make test-identify_align_carrier``, ``make test-identify_clocks``, ``make test-identify_align_loop40`` and ``make test-identify_align_loop20`` (closed loop scored at the plant's true delay)
   * - Automatic step taken from the pass that already used the old step
     - medium
     - Gain extremes taken during the gain estimate of the first capture
     - ``make test-ilc_unit`` (automatic step with the register at 0 and at 3/Jmax), ``make test-identify_auto_step`` at the top level (``CH_LOOP_GAIN`` and ``CH_ALIGN_STEP`` against the model of the capture in both jobs, Jmin and Jmax within 0.00006 and the step within 0.00004)
   * - Tracking step ignores the loop gain, so drift is never tracked with
       gavg = 2 and mu = 1
     - medium
     - The tracking pass writes gamma times e
     - ``make test-ilc_unit`` (tracking pass writes gamma times e), ``make test-track_drift`` and ``make test-track_drift_gain2`` (drift restored with mu = 1 at 60 dB ORx SNR), ``make test-track_drift_snr40`` (the same at 40 dB ORx SNR), ``make test-track_gain_model`` (in the model only the PA gain of 2 refuses a pass that writes e alone)
   * - Rollback waits forever for a slot strobe on a stopped carrier
     - high
     - Strobe timeout applies an armed change at the next pair, ABORT
       withdraws an unflipped trial at the actuator and flips a flipped one
       back at the next pair without a strobe, return to traffic after the
       rollback acknowledge
     - ``make test-actuator_swap`` (strobe timeouts), ``make test-actuator_bank`` (withdraw and immediate flip back of a stopped trial), ``make formal`` (select controller with withdraw and immediate arm, bank swap with ``BANK_OP_STOP``), ``make test-identify_abort_phases`` (ABORT of a tracking trial with strobes stopped), ``make test-identify_abort_armed`` (ABORT of an armed TRACK and IDENTIFY trial with strobes stopped and ``STROBE_TIMEOUT`` at 0), ``make test-track_timeout`` (tracking trial and rollback with strobes stopped, both applied by the timeout), ``make test-top_errors`` (a disable applied by the timeout with the strobes stopped, and counted)
   * - A one-sample delay step between baseline and verification lets a
       candidate commit against a falsely bad baseline
     - high
     - Every repetition of every capture is correlated with REF at D-1, D
       and D+1 once D is known
     - ``make test-observation_unit`` (slip against REF within a capture and in live shots), ``make test-identify_slip`` (slip within a capture, before the verification and between ILC iterations, fails on the logged phase), ``make test-live_slip`` (slip in the live capture of MONITOR, the first live capture of TRACK and a TRACK segment, each ending with ERR_CAP_REJECTS and the live set kept, and no rejection without a slip)
   * - Bank valid bits and bypass were outside the swap, so the first trial
       after reset used an unwritten bank
     - high
     - Per-pair tag carries bypass, bank 0 or bank 1, banks are empty,
       loaded or committed, enable needs a committed bank, a datapath
       configuration write empties both banks
     - ``make test-actuator_bank`` (enable refused without a committed bank, configuration write empties both banks), ``make test-identify_selection`` and ``make test-top_regs`` (enable refused on every chain) at the top level, ``make test-identify_modes`` (enable refused after reset, an APB load, a discard, a rollback and a configuration write, every DAC pair bit-exact through swaps and source switches)
   * - Divergence acted on one iteration late, so every step between 2/J and
       4/J aborted
     - medium
     - Two PLAY buffers, the pass is rerun from the intact u(k) with the
       halved step, check from k = 2
     - ``make test-model_selfcheck`` (theory), ``make test-ilc_unit`` (halving and rerun), ``make test-identify_diverge`` and ``make test-identify_step_bound`` at the top level
   * - REF and shadow banks had no owner between jobs, so a timer job
       overwrote a loaded set
     - medium
     - IDENTIFY captures its own yd unless told otherwise, REF and shadow
       banks carry owner tags
     - ``make test-identify_abort`` (ownership sequences), ``make test-top_errors`` (REF locked after REF_CAPTURE, a load adopted by VERIFY refused to APB, IDENTIFY refused over an APB load)
   * - The latency table broke its own stage rule (26 clocks were really 28)
     - medium
     - Table corrected to 28, two chained adds per stage, table reciprocal
       square root
     - ``make test-actuator_bitexact`` and ``make test-top_bypass`` (28 clocks), ``make synth`` (actuator at the slow corner)
   * - Slip check rejected noise-only repetitions, so L = 64 never completed
     - medium
     - Slip test decides only above a coherence threshold
     - ``make test-observation_unit`` (noise only, L = 64, averaging gain 17.82 dB), ``make test-identify_noise_gain`` (L = 1 to 64 at the top level)
   * - Exact peak guard turned round-to-nearest scaling into clips of up to
       16% of the limit
     - medium
     - Scale rounded down, product truncated, guard-hit counter
     - ``make test-actuator_limit``, ``make test-actuator_nmse`` (-64.2 dB), ``make test-top_peak_limit``
   * - Delay-search peak on the window edge fitted with an uncomputed
       neighbour
     - low
     - One guard lag each side, an edge peak fails the capture
     - ``make test-observation_align`` and ``make test-identify_align_sweep`` (true delay at both window edges and one lag outside)
   * - A limit write left one output pair checked against the old value
     - low
     - The limit in force is the one at the guard stage
     - ``make test-top_peak_limit``, ``make test-identify_modes`` (limit lowered in traffic with DPD live and in playback, at the documented stages), ``make test-formal_sva``, ``make formal-peak_limiter`` (limit at the guard stage)
   * - Pivot-ratio condition estimate runs about 700 times below the true
       condition number
     - low
     - Limit register specified in the estimate's own units
     - ``make test-solver_unit`` (estimate against the true condition number)
   * - Fixed priority on the background slot let APB starve the correlator
     - low
     - Round-robin on slot 3
     - ``make test-observation_unit`` (round-robin wait bound on slot 3), ``make test-identify_abort`` (APB window reads during an identification)
   * - The identification budget left out loading yd
     - low
     - IDENTIFY captures yd at the next valid pair, budget measured from the
       command
     - ``make test-identify_clocks``
   * - A 16-sample tap line cannot hold m + g = 15 for lane 0
     - low
     - Tap depth set by both lanes
     - ``make test-actuator_taps`` (m + g = 15 on both lanes)
   * - Live verification scores the live set and the candidate on different
       traffic
     - low
     - Replaced by the pooled live scoring of the second reading
     - ``make test-monitor_spread`` (0.42 dB over 8 segments at steady load, beside the 1 dB margin), ``make test-identify_track_noisy`` (20 dB ORx SNR with different load)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test
   * - At 20 dB ORx SNR a one-shot live verification on segments of
       different load lets a candidate 15 dB worse commit with a 1 dB
       margin, and a margin above 3 dB stops tracking
     - high
     - Both sets are scored over interleaved segments with pooled norms,
       the ORx noise energy measured during identification is subtracted,
       and a difference within the estimation uncertainty is a rejection
     - Fixed in the sequencer (eight interleaved live segments, noise correction). ``make test-identify_track_noisy`` (TRACK at 20 dB ORx SNR rolled back with ``ERR_NOT_BETTER``, ``CH_NOISE_ENERGY`` within 1.3 standard deviations of the plant's noise), ``make test-monitor_spread``
   * - The baseline capture after a re-identification starts while the
       actuator is still in bypass, so the live set is scored on bypass
       output
     - high
     - Baseline and verification captures start their settle count at the
       later of the signal change and the flip acknowledge
     - Fixed in the sequencer (settle counted from the later of the signal change and the flip acknowledge). ``make test-identify_reidentify_baseline``
   * - A low-drive re-identification verifies only the lower LUT nodes and
       commits a set with flat upper nodes
     - medium
     - Each committed set keeps the peak input amplitude it was verified at,
       and a replacement verified more than a programmed tolerance lower is
       rejected
     - Fixed in the sequencer (verified peak per bank, ``PEAK_TOLERANCE``, ``ERR_LOW_DRIVE``). ``make test-seq_peak``, ``make test-identify_low_drive`` (IDENTIFY at 0.3 of full scale ends with ``ERR_LOW_DRIVE``, the kept peak equal to the model's peak of REF)
   * - A DPD enable or disable written during a job corrupts the baseline
       and can be undone by the job's commit or rollback
     - high
     - Enable and disable are held while a job owns the chain and applied
       as the final selection when it ends
     - Fixed in the bank manager (enable and disable held while a job owns the chain). ``make test-identify_enable_hold``
   * - The slip check near a fractional delay of half a sample flips with a
       small thermal shift and rejects every later capture
     - medium
     - The three-lag correlation pattern measured at alignment is stored,
       and a repetition is classified by its best match to that pattern
       unshifted or shifted by one sample
     - Fixed in the slip check (stored three-lag pattern). ``make test-observation_unit`` (half-sample case), ``make test-identify_slip_half48`` and ``make test-identify_slip_half50``. No test applies a 0.04-sample thermal shift
   * - Tracking after an APB LUT load starts from a theta that does not
       belong to the LUT
     - medium
     - Each bank carries a theta-valid flag, set only by the LUT generator
       and cleared by an APB LUT write, and TRACK is refused while the live
       bank's flag is clear
     - Fixed (theta-valid flag, TRACK refused while it is clear). ``make test-identify_lut_load_track``
