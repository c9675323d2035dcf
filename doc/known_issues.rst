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
   * - Full Macro synthesis and layout
     - The full Macro build is synthesized unit by unit and its top level is
       timed against unit models (the steps of ``make synth-macro``,
       +818.8 ps, hold +32.7 ps, 5,664,806 cells, with the reset paths
       timed). ``make synth-macro`` has not been run as one command, and one
       flat Yosys run of the whole build ran out of memory. The port-slack
       models ignore input slew and output load. No unit has a finished
       layout. The LUT generator run was stopped in detailed routing on a
       loaded machine (see Layout in the sign-off document), and the other
       units have not been placed.
   * - Small-cell synthesis
     - The Small-cell build is timed after synthesis only, against unit
       models (the steps of ``make synth-small`` run one at a time, +889.9 ps
       in the observation unit), and has no layout.
   * - Netlist test of the top level
     - No gate-level test of the top level was run. The smallest top level
       that keeps every unit is well over a million cells, which can be
       neither synthesized flat nor simulated in Icarus in useful time here.
       The gate-level check that was run is ``make netlist-lut_gen``: reset
       from x and the unit test of the LUT generator on its netlist.
   * - Test
     - Reason and state
   * - ``observation_budget``
     - Delay search, refinement and gain estimate take 17,499 clocks at
       N = 8,192 with 256 lags, against the 15,000 of the architecture's
       identification budget, after two attempts (the search streamed at the
       word rate, then the three refinement probes in one pass). The search
       takes 8,780 clocks, bound by its 32 complex products a clock, and the
       probe and gain passes are each bound by the one REF word of slot 2
       every four clocks. A further cut needs a second REF read slot during
       the alignment or a wider search. The whole identification stays
       within the specification's 800,000 clocks (``identify_clocks``).

Checks that fail or do not run
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Reason and state
   * - RTL assertions in the proofs
     - Yosys ``read_slang`` drops the RTL's own concurrent assertions, with or
       without ``|->``, so the proofs check only the properties in the formal
       wrappers.
   * - Size of the flip-flop LUTs and the correlator
     - In one actuator, LUT storage and its read multiplexers are 47 % of the
       cells and the complex multipliers 37 %. A correlator of 64 lanes is
       about half a million gates. Layout of the full design is not expected
       to be feasible in the reference flow without reduced sizes.
   * - ``make coverage``
     - On the last full ``make test`` before landing, the Macro build reached
       97.4 % of its lines, 97.1 % of its branches and 85 of 85 cover points,
       and the Small-cell build 97.0 %, 97.3 % and 82 of 82. The lines and
       branches not reached are listed in ``build/coverage`` and are not
       waived one by one.
   * - CI time
     - The last full ``.ci/run``, in a fresh clone of c59fd54 on 8 cores
       with no other runs on the machine, passed in 49.5 minutes (2,967 s),
       far above the half-hour aim of the specification. Its steps are
       timed in the verification document (Verification, Run time). In the
       run of 9dc59e9, with the same tests, ``make test`` took 2,323 s against
       1,631 s for 118 tests in the run before it, the Macro harness was
       built 18 minutes into the step and the top-level tests ran 21 minutes
       after it. The five tests added between those runs simulate for about
       30 s, and where the rest of the growth comes from was not analysed.
   * - Observation testbench without coverage
     - The observation unit testbench (``observation_unit``,
       ``observation_budget``, ``observation_align``) is built without
       coverage, because gcc spent over an hour of processor time on one
       generated file of its instrumented build, which would put CI past its
       time limit. Its runs add nothing to ``make coverage``, and the
       observation RTL is counted from the top-level runs only.
   * - Sequencer testbench cycle limit
     - The watchdog of ``test-seq_unit`` was raised from 400,000 to 2,000,000
       clocks when the ABORT sweep over every phase of IDENTIFY and TRACK was
       added to the same run. The sweep adds about 1.3 million clocks. The
       checks that ran before are unchanged.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Detail
   * - Narrow checks of the error-path tests
     - ``small_out_of_window`` checks that a delay on the window's edge lags
       is found within 0.5 sample, not within the 0.005 samples that the
       other alignment tests check.
       ``small_pivot`` sets ``TRACK_AMP_THRESHOLD`` to 0xFFFF, far above the
       traffic, so the edge of the threshold is not tried. ``small_gap``
       drops ORx valid past the reject limit only, not a single gap that the
       capture tolerates. ``identify_pivot`` needs ``SOLVER_LOADING`` at 0,
       which normal use would not set, and it checks the kept live set and
       the uncommitted shadow bank only.
   * - Mutant M17 without a proof
     - M17 changes the default shift of ``pair_shift`` in the peak limiter
       and survives the actuator tests. It is waived on the written argument
       that the default shift belongs to a zero power, which never exceeds
       the limit. An eqy proof with the limiter's pipeline registers left
       out of the matching and the ``memory_map`` pass on both designs
       proved 67 of its 71 partitions and rejected a control fault in the
       shift. The four ``z5_r`` partitions hold both copies of the 16 by 17
       bit scale multiplier, whose inputs agree only when the sample is over
       the limit. No solver decided them: Bitwuzla ran 30 minutes on the whole
       proof, Bitwuzla and Yices 15 minutes each on one of the four, and
       ABC's ``pdr`` 14 minutes. The setup is not in the
       repository.
   * - Scope of the mutant proofs
     - eqy starts the registers of the unmodified design undefined and
       compares only defined values, so a proof shows that the two designs
       agree once their state is defined from any start, not from the first
       clock after reset. The proof of M05 covers the default widths of
       ``ozk_fp_to_fixed``. The widths of the observation gain estimate
       (31 and 12) and of the bin fitter (18 and 16) were proved by hand
       with the same setup and are not rerun. ``scripts/mutants.py`` reads
       the verdict of eqy from its log.
   * - Correlator tile in one run
     - The ``corr_tile`` row of the sign-off document, the whole tile mapped
       in one run, predates the latest changes to the tile and excludes the
       reset paths. The tile is timed on the present RTL in two parts
       (``corr_lane`` and ``corr_tile_shell``) with its reset paths. Every
       other unit was timed on its present RTL with the reset paths.
   * - Reset tree before placement
     - Every synthesis figure with the reset timed treats the reset tree as
       ideal and charges 300 ps for it, the delay of an unloaded tree of six
       ``BUFx4f`` levels (236 ps) with a margin for wire. A placed tree over a
       large die can take longer. Only ``make pnr`` times the tree that the
       flow builds, and no unit has a finished layout.
   * - Pipeline stage rule
     - Left in the actuator: stage 10 (chained 5-bit index adds around a 32:1
       multiplexer), stage 24 (multiply followed by a shifter) and stage 25
       (multiply followed by a 2:1 multiplexer). Left in the observation
       unit: 18x14 products of ``ozk_obs_gain``, the 21x14 product of the
       Farrow tap generator, a 34-bit compare in the slip decision, the 33-bit
       compares with a 3:1 select of the largest slip lag power and a 6:1 select in
       front of the 16x16 square of the refinement. Every add of the
       observation unit now has operands of at most 32 bits. The shared
       ``ozk_cordic_mag`` holds a 20x17 multiply. ``ozk_fp_mul``
       holds one 24x12 multiply per stage. The bin fitter's slope division
       ends in a 28-bit increment and compare in one stage.
   * - Condition estimate
     - The loading caps the pivot-ratio estimate near the largest diagonal
       over the loading times the mean diagonal. At the reset loading of
       1e-6 good fits reach 2.0e6 (``identify_clocks``) and the tone of
       ``identify_narrowband`` 2.56e6, so the reset limit of 2.25e6 separates
       them by about 12 %. At a loading of 1e-5 the tone (2.51e5) lies among
       the good fits (1.85e5 to 3.73e5) and no limit separates them. In the
       basis of the solver unit test a narrowband case with a 1 % band
       (7.0e5, 58 % error) and a tone (1.53e6, 82 % error) pass the reset
       limit.
   * - Norm of a fit at low drive
     - The norm check is taken in the balanced basis, so the norm of a fit
       falls with the square of the peak. At 20 dB back-off a noise fit is
       refused only when its terms are large against full scale. A norm in
       gain units would need the exponent of the linear column, which the
       solver does not receive.
   * - Column exponents from one peak
     - The exponents follow the largest sample of the reference. One outlier
       sets them for the whole capture, and in ``identify_clocks`` a corner
       sample at 1.41 of full scale gives a 1.2e-3 diagonal error on a
       fourth-order column.
   * - Candidate NMSE register against the model
     - ``identify_linear`` and ``identify_gain`` pass, but the candidate NMSE
       register is still 0.06 dB (0.05 dB) from the model's NMSE of the same
       capture, with the cause not found.
   * - Conditioned stream not compared bit for bit
     - ``test-farrow_unit`` compares every Q2.13 weight and Q1.15 fine tap of
       the Farrow filter bit for bit with the rule in the observation
       document, but no test compares the conditioned stream of the
       observation unit bit for bit. The observation unit test scores it by
       NMSE.
   * - Slip check coverage
     - The last 40 samples of a repetition or live shot are checked only
       through the next one. A live shot with D below 9 is not checked. A
       live shot is compared with the lag pattern that the delay search
       measured on yd, which fits only traffic of a similar spectrum.
       ``make test-live_slip`` slips the ORx only with the fixed alignment
       and flat pattern at a fraction of 0.3, and the stored pattern in a
       live shot is tested only in the observation unit test. The
       half-sample directed tests inject a real one-sample slip but no
       0.04-sample thermal shift.
   * - ABORT waits for a started computation
     - An ABORT waits for a running delay estimate, solve or LUT build, so its
       bound reaches 35,000 clocks in the fit phases. An ABORT of a trial
       that has flipped returns the chain to its live set at the next pair,
       so the linearization can change once inside a slot. The constants of
       the ALIGN row of the bound were measured only at N = 1,024 with 16
       lags, and ``identify_abort_phases`` still checks the ALIGN row with
       its former N/2 term, which is stricter than the specification now
       states.
   * - Small-cell slope loads
     - Slope window writes alone do not make the shadow bank an APB load for
       the bank manager, so until a LUT or theta write is made an IDENTIFY or
       TRACK can claim the bank and replace the table. The APB load rules of
       ``ozk_bin_slope`` are tested only for a load that writes slopes, then
       the LUT, then the last slope (``small_load``). DISCARD, a datapath
       configuration write and a LUT-only load, which must each leave the
       bank without a valid table, are not run by any test.
   * - Small-cell TRACK scoring
     - ``small_track`` reconstructs the live x as the rotation of the traffic
       period that best matches the error, because the verification capture
       overwrites REF. The check holds while the error follows x, and would
       fail on a TRACK of a well-linearized chain.
   * - Choice of the gain extreme
     - The gain pass orders samples by a key with 16-bit mantissas. When two
       ratios lie within about 7e-5 of each other, the sample next to the
       true extreme can be reported.
   * - Noise energy of a TRACK
     - TRACK subtracts the noise energy of the last IDENTIFY or VERIFY of
       the chain and does not measure its own. In ``identify_track_noisy``
       it comes from the 40 dB identification, about 20 dB below the noise
       of the TRACK, so the noise-corrected decision is not checked at the
       noise it runs in. The test checks ``CH_NOISE_ENERGY`` against the
       plant's noise only at 40 dB.
   * - Tracking tests against a wrong loop gain
     - ``make test-track_gain_model`` shows in the model that only ``track_drift_gain2`` would reject a tracking pass that
       writes e instead of gamma times e, because the PA gain of
       ``track_drift`` is close to 1.
   * - Format of the complex normalization
     - The observation document says c is cut to a 14-bit mantissa and a
       shift, but not its sign convention or rounding. ``monitor_delay``
       assumes a signed mantissa, one shift for both parts and an arithmetic
       shift right, and agrees with the register to 0.01 dB.
   * - Delay estimate on signals that do not repeat in N
     - Every alignment test plays a signal that repeats in N. The
       delay-estimate figure for other signals rests on a floating-point
       model of the refinement and on IDENTIFY runs on the Macro build that
       are not part of any make target.
   * - Slip check on a tone
     - On a narrowband signal the three lags of the slip check correlate
       almost equally, and ``identify_narrowband`` switches the check off
       (``CAP_SLIP_COHERENCE`` = 0xFFFF). The check on such a signal is
       untested.
   * - Arm latency of a DPD enable
     - The interface document now gives the clock on which a
       ``CH_CTRL.DPD_EN`` write arms, but ``identify_swap_strobe`` still
       checks only that the flip lands on a strobe, not the first strobe the
       rule allows.
   * - Error codes only counted
     - ``ERR_STROBE_TIMEOUT`` and ``ERR_LUT_SATURATED`` are documented as
       unused and never logged. A change applied on the strobe timeout and a
       saturated LUT entry are only counted, so the tests print these counts
       rather than check a log entry or an interrupt.
   * - Register meetings not tested
     - A job command meeting a timer visit, an APB and a job theta access, a
       counter clear meeting an event, and several log entries on one clock
       cannot be placed on one clock from the ports and are not tested.
   * - Gap and overrange rejections
     - ``identify_job_errors`` checks only that overrange and gap
       rejections together reach the reject limit, because it was written
       while overrange flags of invalid ORx pairs still counted. They are now
       ignored, so the test could tell the two apart.
   * - Paths between units
     - Paths across unit boundaries are timed at the top level of the full
       build. The worst is +818.8 ps, from ``i_paddr`` through the register
       block and the bank manager into the theta grant of the solver. Nets
       that fan out to the four actuators are unbuffered before placement,
       and the unit models do not grow with input slew.
   * - Unreached endpoints of the full build
     - The timing of the full build lists 674 endpoints that no path
       reaches. The ones traced are driven by output bits that their source
       unit ties to a constant. The rest have not been traced one by one.
   * - OBS write after a failed capture
     - A watchdog fail on one of the first pairs of a word left the stream of
       the capture running, so ``o_cap_busy`` fell while that word was still
       being packed. It was written to OBS after the capture had ended, and in
       ``make test-formal_sva`` built without coverage its write met the first
       REF write of a capture started at once (``a_write_not_overrun`` of
       ``ozk_obs_capture`` at clock 223,307 of seed 7). A fail now stops both
       streams as an abort does, and ``a_idle_quiet`` checks that an idle
       controller takes no pair and has no word in flight. The case
       ``fail restart`` of ``make test-observation_unit`` fails on the old
       RTL. The top level could not reach the overrun, because the sequencer
       starts a capture after a failed one only once it has unwound the job,
       which by its state sequence takes at least nine clocks after
       ``o_cap_busy`` falls. No top-level test aims at this, and
       ``a_idle_quiet`` is checked in simulation only.
   * - Correlator timed in parts
     - The correlator is timed with a model of its tile, and the tile with
       the model of the wide lane in all 64 lanes. The narrow lane shape is
       not synthesized alone, and the one-run synthesis of the tile
       (``corr_tile``) has not been repeated on the present RTL.
   * - Coverage of failed runs
     - A run that ends in ``$fatal`` writes no coverage data, so a test that
       fails also fails ``make coverage``, and its partial coverage is lost.
   * - Testbench compiled with coverage
     - The harness code in ``dv/`` is instrumented like the RTL and then
       left out of the count. It adds to the build and run time of every
       test. A Verilator configuration with ``coverage_off`` for the
       testbench files was not tried.
   * - Coverage merged over instances
     - A line of a module with several instances (four actuators, 64
       correlator lanes) counts as reached when one instance reached it.
   * - Cover points inside the block
     - The learning, swap and limiter cover points read signals inside the
       block by name (``halvings`` and ``ack`` of ``ozk_dpd``, the lane
       signals of ``ozk_ilc_law``, the compare stage of
       ``ozk_peak_limiter``). A rename there breaks the harness build. The
       limiter point takes the source of a pair from 22 clocks before its
       compare, so a pair limited within a few clocks of a source change can
       be counted under the other source.
   * - Case statements without a default
     - Verilator gives no branch point to the missing default of a case
       statement, so such a fall-through is not counted as a branch.
   * - Exclusions by line number
     - Each exclusion is a line range. ``make coverage`` fails on a range that
       matches no point, but a range that an edit has moved onto other code
       is not detected, so the ranges must be checked when their files
       change.
   * - Register-test harness outside ``make test``
     - ``test-top_regs_only`` runs only as the unmutated run of ``make
       mutants``, which fails if it does not pass. It compiles the same test
       body as ``test-top_regs``, but a change that builds the full harness
       and breaks only the single-test build (for example a test body that
       relies on another entry's initial block) is found by ``make mutants``
       and not by ``make test``. The random values of the test can differ
       between the two harnesses (see Verification, Adding a test), so its
       rows are killed by the same checks on other random data than
       ``test-top_regs`` draws.
   * - Two compile units in the Macro harness
     - With the compile jobs that ``make test`` gives it (``JOBS=2``,
       ``FIRST_JOBS=4``), Verilator concatenates the 1.3 million lines of
       fast C++ of the Macro harness into two compile units of about 650,000
       lines. Its build then runs about two heavy compiles in parallel, and a
       one-line RTL change recompiles at least one of them (779 s of
       processor time against 1,721 s for the whole build, see Verification,
       CI time). Built with ``--output-groups 8`` the harness took 1,782 s
       of processor time, 3.5 % more. Its wall time could not be judged on
       the loaded machine, so the option was not adopted. The harness
       command carries ``-j`` twice, ``JOBS`` from the simulation flags and
       then ``FIRST_JOBS``, and the two compile units match the first. An
       unfinished look at this found that Verilator may take the first
       ``-j`` and, under a parallel make, join the make's job server, so
       ``FIRST_JOBS`` may never reach the harness compile. Cold builds of the
       Macro harness alone measured 16.8 minutes and 1,697 s of user time
       with the present flags, and 20.8 minutes and 2,151 s with
       ``--output-groups 8 --build-jobs 2``, at load averages of 2 to 4. No
       change was adopted.
   * - Traffic kept after a failed or aborted job
     - ``identify_abort``, ``identify_rollback``, ``identify_abort_phases``,
       ``identify_blanking``, ``identify_job_errors``,
       ``identify_narrowband``, ``identify_slip``, ``live_slip``,
       ``identify_lut_load_track`` and ``track_timeout``
       check that a job left the live set by comparing one traffic period
       with the output of the same chain before the job. This shows that the
       output did not change, not that it is correct. Only
       ``identify_abort_armed`` scores the traffic after the job against the
       bit-exact actuator model on the live LUTs.
   * - Withdraw against a coinciding strobe
     - When the strobe that applies a trial falls in the clock in which the
       withdraw of an ABORT reaches the actuator, the candidate stands and
       is flipped back at once. No top-level test places an ABORT on that
       clock. ``identify_abort_armed`` shows the withdraw itself, because
       its IDENTIFY puts out no pair of the candidate.
   * - Tests that pass without their mend
     - ``identify_align_carrier`` also passes on the RTL before the carried
       rounding of the Farrow fine taps (worst +0.0034 samples against the
       limit of 0.005), so only ``test-farrow_unit`` catches a return of
       the old rounding. In ``identify_ref_chain`` the captures with valid
       gaps, with SLOT_START and of MONITOR passed on the RTL before the
       start-clock tap select, and only the captures with every pair valid
       failed. The early slip of ``identify_slip_tone`` was rejected before
       the largest-lag coherence rule as well. ``identify_diverge_floor``
       fails under the earlier divergence rule only through its count of
       halvings, on one ORx seed.
   * - Capture fail during a slip-check read
     - ``identify_slip_fail`` and ``small_slip_fail`` place a fail between a
       grant and the data of a slip-check REF read only in the first MONITOR
       after a reset with ``CAP_WATCHDOG`` at 291 to 293, and they see the
       misrouted read only through the RTL assertion ``a_start_when_idle``.
       No effect at the ports was found, and the sweeps without a reset
       before the job never placed the fail there. The observation unit case
       ``slip_stop`` places it in 28 of 64 runs.
   * - Waiting slip request at the next capture
     - A capture that ends while a slip-check REF request still waits for
       its slot keeps the port with that request until its grant, and the
       read is dropped. An averaged capture started within about 2 clocks,
       whose first word reaches the slip check before that grant, would have
       the check overwrite the waiting request. The sequencer starts no
       capture that soon after a failed or aborted one, because the job ends,
       and no test covers the case.
   * - Stale reject counts in the harness
     - The reject watch of the identification tasks reads ``CAP_REJECTS``
       from PHASE_CAPTURE on when its phase gate is set, which only the slip
       comb tests do. If ``JOB_STATUS`` showed PHASE_CAPTURE one clock before
       the capture cleared its counts, a count of the previous job could be
       read. Other tests that watch rejects in a job with ``USE_REF`` were
       not checked for this.
   * - Divergence margins
     - The step bound flags a step above 2/Jmax in iteration 1 only when
       ``CH_LOOP_GAIN.JMAX`` holds a measurement of the loop in use. With no
       Jmax measured (``ALIGN_FIXED`` after reset, or a chain never
       estimated) and under the gain law only the error check applies, and
       it flags a growing error once it has doubled. In the model
       self-check, 2.2/Jmax on the noiseless memoryless PA is then flagged
       only in iteration 13. In ``make study-divergence`` the error check
       alone flags 2.2/Jmax on the PA with memory in none of 80 runs of
       8 iterations, and 2.5/Jmax in 35 of 80. On the PA with memory the
       sample-wise Jmax overstates the in-band loop gain, so the bound can
       halve a step that would converge. In the model of
       ``identify_step_bound`` the error of 2.5/Jmax grows by 2.7 dB from
       iteration 2 to 3, 0.3 dB short of rho = 2.0, so the detection in
       iteration 4 that the test expects rests on that margin.
   * - Gains behind the init-gain tests
     - ``identify_auto_gain`` and ``small_auto_gain`` form the expected step
       from the ``CH_LOOP_GAIN`` words that the design reports, so a fault
       that gave the register and the divider the same wrong Jmin and Jmax
       would pass them. Only ``identify_auto_step`` compares the gains with
       the model. A rough model of the Macro case with an integer alignment,
       no fraction and no noise gave Jmin 0.81 and Jmax 1.39, against about
       0.88 and 1.13 read from the design. The fractional alignment that the
       model left out may account for the gap, which was not looked into
       further. At an init gain of 1.0 the tests cannot tell a step that
       leaves out the init gain from the right one.
   * - Wall-clock guards seen as kills
     - ``scripts/mutants.py`` counts a run stopped by the ``timeout`` guard
       of a make target as a time-out only when make reports exit status
       124. ``test-correlator_unit`` and ``test-formal_sva`` keep the
       simulator's status themselves and fail with another status, so a
       guard expiry there would count as a kill. Their guards (300 s and
       180 s) lie far above their runs with coverage (2.8 s and 0.5 s of
       processor time for the two correlator runs, 11.8 s for
       ``formal_sva``).
