Sequencer
=========

The sequencer (``ozk_seq``) runs the adaptation jobs of the block. It takes
one command at a time from the register block, latches the job parameters,
drives the observation unit, the ILC engine, the fit (the correlator, solver
and LUT generator of the Macro build or the bin fitter of the Small-cell
build) and the bank manager through the steps of the job, and reports
the outcome in ``JOB_STATUS``, ``JOB_CLOCKS``, the error log and the
interrupt. It also holds the owner tag of REF and starts the automatic
tracking and monitoring visits.

======================  ======================================================
Module                  Function
======================  ======================================================
``ozk_seq``             selected chain view, leaves and their connections
``ozk_seq_job``         command intake, start checks, main job sequence,
                        unwind and restore, phase of the job
``ozk_seq_steps``       ILC and score leaves, the decision unit and its
                        operands, merge of the bank, capture and pass requests
``ozk_seq_report``      ``JOB_STATUS``, ``JOB_CLOCKS``, log entries, answer
                        pulses, NMSE registers and NMSE alarm
``ozk_seq_own``         REF owner tag, parameters latched at the job start,
                        measured alignment and step of the job
``ozk_seq_score``       capture-and-score steps: own REF capture, baseline and
                        live capture with their NMSE or tracking pass, NMSE
                        alarm
``ozk_seq_ilc``         init pass and the K iterations of an identification
``ozk_seq_trial``       pooled norms, noise energy and verified peak of each
                        chain, NMSE reports and decision operands of the trial
``ozk_seq_trial_ctrl``  trial swap, verification captures, pooled live
                        segments, decision request, commit or rollback
``ozk_seq_fit``         correlator passes, solve and LUT build, theta port of
                        the solver and the LUT generator (Macro build only)
``ozk_seq_decide``      FP32 comparison ``a * b * m <= c * d``
``ozk_seq_timer``       interval timer and choice of the chain to visit
======================  ======================================================

The main sequence starts one leaf at a time with a start pulse and waits for
its done or fail pulse, which carries an error code and the phase it
happened in. ``ozk_seq_score`` takes the answers of the capture and the pass
as ``seq_answer_t`` (busy, done, fail and code) of the package.
``ozk_seq_job`` sends its start and stop pulses as ``seq_order_t`` and sees
each leaf as ``seq_leaf_t`` (busy, done, fail, code and phase).

Jobs
----

A job works on one chain. The command is passed by the register block on the
clock after the ``JOB_CMD`` write.

===========  ====  ======================================================  ======================
Job          Code  Steps                                                   Refused at start with
===========  ====  ======================================================  ======================
REF_CAPTURE  1     chain input into REF, REF tagged with the chain          none
IDENTIFY     2     REF, ILC iterations, fit, baseline, trial, decision      see below
TRACK        3     live capture, tracking pass, fit from the live theta,    see below
                   trial in traffic, live verification, decision
MONITOR      4     live capture and NMSE pass, alarm check                  ERR_NO_ALIGNMENT
VERIFY       5     REF, baseline of the live set, trial of the APB load,    see below
                   decision
ABORT        7     stops the running job at its next safe point             never
===========  ====  ======================================================  ======================

The parameters of the register block (``ILC_*``, ``CAP_*``, ``SOLVER_*``,
``TRACK_MU``, ``MARGIN``, ``NMSE_ALARM``, ``PEAK_TOLERANCE``) and the
alignment of the chain are latched on the clock the job starts, so a write during a job takes effect at
the next job. Outside a job the units see the registers themselves, which
matters for the settle count of a steer to ``CAP_CTRL.ORX_SELECT``. The
datapath configuration of the chain cannot change while the job owns it,
because the register block refuses such writes.

The checks below run at the start of a job in this order. The first three
take one clock and the bank request of the last one takes two. A refused job ends
with the job error interrupt and one log entry.

=============================================  ====================  ======================  =============
Condition                                      Jobs                  Code                    Logged phase
=============================================  ====================  ======================  =============
alignment of the chain not known               see below             ``ERR_NO_ALIGNMENT``    PHASE_ALIGN
``USE_REF`` with no REF loaded for the chain   IDENTIFY, VERIFY      ``ERR_NO_REF``          PHASE_REF
bypass live, or live theta-valid flag clear    TRACK                 ``ERR_NO_COMMITTED``    PHASE_IDLE
shadow bank claim refused                      IDENTIFY              ``ERR_OWNED_STORE``     PHASE_REF
shadow bank claim refused                      TRACK                 ``ERR_OWNED_STORE``     PHASE_CAPTURE
no APB load in the shadow bank to adopt        VERIFY                ``ERR_OWNED_STORE``     PHASE_REF
=============================================  ====================  ======================  =============

The alignment check applies to TRACK, MONITOR and VERIFY, and to IDENTIFY
only when ``ILC_CTRL.ALIGN_FIXED`` is set. Otherwise IDENTIFY estimates the
alignment itself, as described below.

Identification
--------------

IDENTIFY of chain c runs the steps below. The phase in ``JOB_STATUS`` follows
the step, and ``ITERATION`` shows k.

#. The shadow bank is claimed for the job (``BANK_OP_CLAIM``) and the ORx is
   steered to c. Unless ``USE_REF`` names a REF loaded for c, yd is captured
   from the chain input into REF in reference mode, from the next valid pair
   (PHASE_REF).
#. The init pass writes u1 into PLAY0 and the ten Gram passes of the
   correlator are started beside it on the background slot of REF
   (PHASE_INIT).
#. The playback starts on PLAY0, c is switched to playback and
   ``i_job_bypass`` asks the bank manager for bypass. The first capture
   waits until the actuator is in bypass, the receiver has settled and the
   playback has started its signal (PHASE_SETTLE).
#. For k = 1 to K an averaged capture of L repetitions is taken (PHASE_CAPTURE)
   and the update pass writes u(k+1) into the other PLAY buffer
   (PHASE_UPDATE). The next capture starts only once the playback has moved
   to that buffer. Divergence reruns are made by the ILC engine itself. In
   iteration 1 the alignment estimate runs between the capture and the
   update pass (PHASE_ALIGN).
#. The playback is restarted on REF and the bypass request is dropped, so yd
   goes through the live set, or through bypass while nothing is committed.
   The H^H u* pass, the solve and the LUT build into the shadow bank start at
   the same time (PHASE_FIT, PHASE_SOLVE, PHASE_LUT). u* is the buffer the
   last update pass wrote.
#. The baseline capture and its NMSE pass run while the fit works
   (PHASE_BASELINE). Their norms go to ``CH_NMSE_LIVE_*``.
#. When the fit is done the bank is marked built (``BANK_OP_BUILT``) and the
   trial is requested. The candidate is flipped in at the next repetition
   start of the playback (PHASE_TRIAL).
#. The verification capture and its NMSE pass are taken (PHASE_VERIFY). Their
   norms go to ``CH_NMSE_CAND_*``. With L of 2 or more a capture of one
   repetition and its NMSE pass follow, which measure the noise energy of
   the chain (see Live scoring).
#. The candidate is committed when
   ``err_cand * ref_live * M <= err_live * ref_cand`` and its verified peak
   meets the floor set by the live bank (PHASE_DECIDE). Otherwise it is
   rolled back, and the job ends with ``ERR_NOT_BETTER``, which the bank
   manager logs, or with ``ERR_LOW_DRIVE`` as described under Decision.
#. The chain returns to traffic and the shadow bank is released
   (PHASE_RESTORE).

A capture counts its settle time from the later of the playback's signal
change and the actuator's acknowledge of a flip of the chain being played.
The top module passes both events to the observation unit as one signal.
The baseline therefore never scores pairs of the bypass used for the
iterations, and the verification never scores pairs of the live set.

The source of the chain goes back to traffic only after the last flip has
been acknowledged, because until then the playback supplies the frame
strobes. Both the flip back from bypass and a rollback complete within one
repetition of the playback. Every job ends only when the actuator has
drained the pairs of the previous selection (``i_act_drain`` low), so the
shadow window is open again when the interrupt is raised.

Alignment estimate
------------------

Unless ``ILC_CTRL.ALIGN_FIXED`` is set, IDENTIFY starts with the alignment of
the chain marked unknown, whatever ``CH_ALIGN_DELAY.KNOWN`` holds. The first
averaged capture is therefore taken with ``i_align.known`` low, and its slip
check compares each repetition with the committed sum. When that capture is
done, ``ozk_seq_ilc`` pulses ``i_align_start`` of the observation unit. The
delay search over ``CAP_SEARCH_WINDOW``, the fractional refinement and the
gain estimate then run on the committed OBS bank, and no capture or pass is
started until ``o_align_done`` or ``o_align_fail``.

The update of the observation unit (delay, fraction, c and ``known``) is
written into the ``CH_ALIGN_*`` registers of the chain and replaces the
latched alignment of the job, so the update passes, the baseline and the
verification of this job use it. The gain extremes go straight to the ILC
engine. When ``ILC_CTRL.AUTO_STEP`` is set, the automatic step of the ILC
engine, ``2 * init_gain / (Jmin + Jmax)``, is also written into
``CH_ALIGN_STEP`` and the latched alignment when ``o_auto_step_valid`` is
raised. The update pass waits for that step.

A failed estimate ends the job with the error code of the observation unit
(``ERR_OUT_OF_WINDOW``) in PHASE_ALIGN. The update that comes with the
failure clears ``CH_ALIGN_DELAY.KNOWN``, and the live set is not changed.
An unwind waits until the estimate is idle, so that no capture of the next
job starts while the refinement still reads the capture memory.

With ``ILC_CTRL.ALIGN_FIXED`` set, IDENTIFY uses the programmed ``CH_ALIGN_*``
values and is refused with ``ERR_NO_ALIGNMENT`` when they are not marked
known. TRACK, MONITOR and VERIFY always use the stored alignment.

Other jobs
----------

VERIFY adopts the APB load in the shadow bank (``BANK_OP_ADOPT``), captures
REF unless ``USE_REF`` names a loaded REF, and then runs steps 5 to 10 above
without a fit and without bypass.

REF_CAPTURE runs step 1 without a claim and tags REF with the chain.

TRACK claims the shadow bank and takes a live capture of x and the ORx
through the live set. The tracking pass writes gamma times the error into
PLAY0 and its norms are the live NMSE. The correlator then runs the Gram and
H^H r passes on the live x in REF, the solver forms theta_live + mu *
delta_theta from the live bank's theta, and the LUT generator builds the
shadow bank. The live set and the candidate are then scored on eight
interleaved live segments in traffic, and commit or rollback follow by the
rule given under Live scoring.

In the Small-cell build the fit step of IDENTIFY and TRACK is the bin fitter
(``ozk_bin_fit``), started and awaited through the same start, abort, done
and fail signals. After the iterations it sets every node of the shadow LUT
from yd in REF and u* in the last PLAY buffer while the baseline runs, and it
writes the AM/AM slope table of the shadow bank. In TRACK it reads the live
LUT and moves each node by the step scaled with the live bank's slope table
towards the error that the tracking pass wrote into PLAY0, and it copies
that table into the shadow bank. The table is part of the set, so it is
committed and rolled back with the LUT. A set is trackable in this build
when its bank holds a complete slope table, and the TRACK check at the start
and the timer's choice of a chain to track use that flag in place of the
theta-valid flag. A TRACK whose live bank has no complete table therefore
ends with ``ERR_NO_COMMITTED`` in PHASE_IDLE. An unwind stops the bin fitter
at once instead of letting it finish. Trial, verification and decision are
those of the Macro build.

``JOB_STATUS`` shows the step that the sequence waits on, as in the Macro
build, where the baseline likewise hides the phases of the fit running
beside it. While the bin fitter runs, IDENTIFY shows PHASE_BASELINE until the
baseline capture and its NMSE pass are done and PHASE_FIT after that, and
TRACK shows PHASE_FIT. The bin fitter itself reports PHASE_FIT, which is the
phase of a failure it raises. PHASE_LUT follows in both jobs for the few
clocks in which the bank is marked built (``BANK_OP_BUILT``), after the bin
fitter has finished. PHASE_SOLVE never appears in this build.

MONITOR takes a live capture through the live set, writes the NMSE norms of
the chain and raises ``IRQ_STATUS.NMSE_ALARM`` when
``err > ref * NMSE_ALARM``.

The live captures of TRACK and MONITOR run with the alignment known, so
every shot is checked for a slip by the observation unit. A slipped shot is
retaken, and a capture with more rejected shots than ``CAP_REJECT_LIMIT``
fails with ``ERR_CAP_REJECTS``, its slips counted in ``CAP_REJECTS``. The job
then unwinds as described under Abort and errors.

========================================  ===============  ===============================================
Failed live capture                       Logged phase     Outcome
========================================  ===============  ===============================================
MONITOR                                   PHASE_CAPTURE    no NMSE norms written, no NMSE alarm
first live capture of TRACK               PHASE_CAPTURE    shadow bank released with nothing written,
                                                           live set unchanged
live segment of TRACK                     PHASE_VERIFY     trial rolled back, candidate not committed,
                                                           live set unchanged
========================================  ===============  ===============================================

Decision
--------

The comparison is made in FP32 by ``ozk_seq_decide`` with one multiplier.
``MARGIN`` (unsigned Q4.12) is converted to FP32 at the job start. The two
products ``err_cand * ref_live * M`` and ``err_live * ref_cand`` are each
rounded to nearest even, so a candidate within one or two units in the last
place of the boundary can fall either way. Equality commits.

Verified peak
~~~~~~~~~~~~~

A candidate verified at low drive has never exercised its upper LUT nodes,
so it must not replace a set verified at higher drive. Each bank that a job
commits therefore keeps the peak power of its verification capture

``P = max(I^2 + Q^2)``

over the pairs at the input of the job's chain while the verification
capture runs. In IDENTIFY and VERIFY that input is the playback of REF, so
``P`` is the largest ``|yd|^2`` in REF. In TRACK it is the traffic of the
four live segments scored on the candidate. The squares are exact and ``P`` is kept as a
32-bit unsigned integer per chain and bank.

When the NMSE comparison passes, the candidate's ``P`` is compared with the
floor

``F = floor(P_live * FLOOR / 2^16)``

where ``P_live`` is the peak kept for the live bank and ``FLOOR`` is
``PEAK_TOLERANCE.FLOOR`` latched at the job start. A candidate with
``P < F`` is rolled back, and the job ends with ``ERR_LOW_DRIVE``, logged
once by the sequencer in PHASE_DECIDE. A candidate that fails the NMSE
comparison ends with ``ERR_NOT_BETTER`` whatever its peak. While the live
selection is bypass there is no floor. ``FLOOR`` = 0 accepts any drive, and
software writes it to replace a set on purpose with one verified at lower
drive. A TRACK on traffic loaded more than the tolerance below the load at
which the live set was verified also ends with ``ERR_LOW_DRIVE``.

Only the peak of the live bank is ever read, and a live bank is always
committed, so the kept value of a bank that is empty or loaded is never
used.

================================================  =========================================
Event                                             Kept peak
================================================  =========================================
reset                                             cleared, both banks empty
commit by IDENTIFY, TRACK or VERIFY               ``P`` of its verification, for that bank
rollback, ABORT                                   unchanged
``CH_CTRL.DISCARD``                               shadow bank empty, its peak unused
APB load into the shadow bank                     unused until VERIFY commits the load
                                                  with its own ``P``
datapath configuration write                      both banks empty, no floor until the
                                                  next commit
DPD disable, DPD enable                           unchanged, no floor while in bypass
================================================  =========================================

The kept peaks of the two banks read in ``CH_PEAK_BANK0`` and
``CH_PEAK_BANK1`` of the chain.

Live scoring
~~~~~~~~~~~~

TRACK scores both sets on the same traffic. After the fit it takes eight
live segments, each a live capture of N samples with its NMSE pass, in the
order candidate, live, live, candidate, candidate, live, live, candidate.
This order cancels a load that drifts linearly over the segments. Before a
segment of the other set the chain is flipped, to the candidate by a trial
request and back to the live set by an ABORT request, which rolls the trial
back without a log entry. A TRACK therefore makes five flips, each at a slot
strobe or after the strobe timeout. The error and reference norms of each
set are summed in FP32 into ``E_live``, ``R_live``, ``E_cand`` and
``R_cand``, which are written to ``CH_NMSE_LIVE_*`` and ``CH_NMSE_CAND_*``
before the decision. The first live capture, from which the fit works, is
not pooled. ``JOB_STATUS`` shows PHASE_TRIAL during a flip, PHASE_VERIFY
during a segment and PHASE_DECIDE from the noise correction on.

The ORx noise energy is measured by every IDENTIFY and VERIFY with L of 2
or more. Right after the verification capture of L repetitions (error norm
``E_L``) a capture of one repetition is taken with its NMSE pass (error
norm ``E_1``). Both play yd through the candidate, so their distortion is
the same and the difference of the two norms is noise. The noise energy
per sample of the chain is

``eta = (E_1 - E_L) * L / ((L - 1) * N)``

or 0 when the difference is negative. It is kept per chain in FP32, cleared
by reset, and replaced by every such measurement, whether the candidate
commits or not. A job with L = 1 leaves it unchanged. It reads in
``CH_NOISE_ENERGY`` of the chain.

With ``n = 4N`` samples per set, TRACK forms

``E'_live = max(0, E_live - n * eta)``

``E'_cand = E_cand - n * eta + 3 * sqrt(2n) * eta``

and commits when ``E'_cand * R_live * M <= E'_live * R_cand`` and the
verified peak meets the floor. The term ``3 * sqrt(2n) * eta`` is three
standard deviations of the difference between the noise energies of two
pools of n samples, so a candidate whose gain lies within that uncertainty
is rolled back with ``ERR_NOT_BETTER``. With ``eta`` = 0 the rule is the
comparison of the pooled norms. ``n * eta`` is formed by an exponent shift,
``eta`` times ``3 * sqrt(8N) - 4N`` by one FP32 multiply with the constant
below, and the two sums by FP32 adds rounded to nearest even.

==========  ======================  ==============
log2 N      ``3 * sqrt(8N) - 4N``   FP32
==========  ======================  ==============
10          -3,824.471              0xC56F0789
11          -7,808                  0xC5F40000
12          -15,840.942             0xC67783C5
13          -32,000                 0xC6FA0000
==========  ======================  ==============

The live captures do not count the samples whose Farrow window runs off
either end, so the noise removed from a pool is slightly more than it holds.

REF owner tag
-------------

REF carries a tag with a valid flag, the chain it was captured from (or any
chain for an APB load) and a pending flag for a load that its job has not
used yet.

=============================================  ===================================
Event                                          Tag after it
=============================================  ===================================
REF_CAPTURE done                               valid for the chain, pending
own yd capture of IDENTIFY or VERIFY done      valid for the chain
APB write into REF                             valid for any chain, pending
live capture or reference capture starts       not valid
job with ``USE_REF`` ends                      pending cleared
=============================================  ===================================

APB writes into REF are refused with ``ERR_OWNED_STORE`` while a job runs and
while REF holds a pending REF_CAPTURE load. An automatic visit is skipped
while REF holds any pending load, so a timer job never overwrites it. A
command may overwrite it, because software asked for that.

Automatic visits
----------------

With ``AUTO_CTRL.TRACK`` or ``AUTO_CTRL.MONITOR`` set, the timer counts
``TIMER_INTERVAL`` clocks and then offers the next chain of
``AUTO_CTRL.CHAINS`` after the one visited last. The visit runs TRACK when
tracking is enabled and the chain can be tracked (alignment known, a live bank
with its theta-valid flag set, no APB load in the shadow bank), otherwise
MONITOR when monitoring is enabled and the alignment is known. A visit that
finds the sequencer busy, a pending REF load or neither job possible is
skipped, and the timer starts its next interval. A command written on the
clock a visit starts replaces the visit, and an ABORT written on that clock
cancels it without an interrupt.

Abort and errors
----------------

An ABORT command, a failed capture, a failed pass, a failed solve or a refused
bank request ends the job through the same unwind.

#. The failure is logged once with its code, the chain and the phase in which
   it happened (``ERR_ABORTED`` for ABORT).
#. The iteration and trial sequences stop, a running capture is aborted and
   the correlator run is aborted. On the first clock of the unwind
   ``o_pass_abort`` stops the ILC engine, which ends a running pass and the
   playback at once. The read stream of a stopped pass has no stop input,
   so the unwind waits for ``i_cond_busy`` to fall before a later pass or
   capture can meet it. A running delay estimate, solve or LUT build is
   allowed to finish.
#. ``BANK_OP_STOP`` withdraws a trial that has not flipped or flips back one
   that has, in both cases without waiting for a slot strobe.
#. The bypass request is dropped, and the job waits until the trial is idle
   and the actuator shows the live selection again. If the unwind stopped
   the playback, it is started once more on the buffer it was reading, so
   its first pair is the frame strobe of the flip back.
#. The playback stops, the chain returns to traffic, the ORx goes back to
   ``CAP_CTRL.ORX_SELECT``, the shadow bank is released, and the job ends
   with the error interrupt and the code in ``JOB_STATUS.RESULT`` once the
   actuator has drained the pairs of the previous selection.

ABORT is taken in every state except the one-clock waits for a bank manager
answer and the unwind itself. An ABORT that reaches RESTORE while a rollback
still waits for its strobe sends ``BANK_OP_STOP`` once, so the flip back
applies at once and the job ends with its own result. The bound from the ABORT write to the
interrupt is given per job and phase in the interface specification. An ABORT with no job running has no effect. A
command other than ABORT that reaches the sequencer while a job runs is
logged with ``ERR_BUSY`` and dropped. The register block normally refuses it
first.

A DPD enable or disable written while the job owns the chain is held by the
bank manager and applied after the job, as described there.

Integration
-----------

``ozk_dpd`` connects the units as follows where the connection is not a plain
port-to-port wire.

* The ORx select of the register block (the job's chain while a job observes,
  ``CAP_CTRL.ORX_SELECT`` otherwise) is requested from the observation unit
  whenever it differs from ``o_orx_sel``, and once at every job start so the
  receiver settles after reset. ``o_orx_sel`` comes from the observation
  unit.
* In the Small-cell build the 10-bit ORx samples are placed in the upper bits
  of the 14-bit samples.
* ``o_dac_valid`` and ``o_dac_pair`` are gated with ``i_rst_n``, because the
  actuator output register clears only one clock into reset.
* The playback index, valid and signal change are registered once before the
  observation unit, which places them at the actuator input stage where the
  chain taps are taken. One ``CH_ALIGN_DELAY`` therefore serves averaged and
  live captures, as the register description defines it.
* The theta requests of the solver and the LUT generator share the job theta
  port of the bank manager. Solver reads name the live bank, solver writes
  and generator reads the shadow bank. A solver write is held while the
  shadow window is closed.
* The correlator takes its column exponents from the peak of REF, as given
  under Column exponents in the correlator description.
* ``CH_LUT_SAT_COUNT`` receives one count per saturated LUT entry of a build.
  In the Small-cell build a node counts once, after the bin fitter is done.
* ``ozk_seq_fit`` passes the correlator's saturation count of its last run
  to ``CORR_SAT_COUNT`` unchanged. The Small-cell build ties it to zero.
* In the Small-cell build the bin fitter reads the live LUT through the
  actuator LUT read port of the job's chain. The register block has priority,
  and the fitter's read is granted on every clock the register block leaves
  the port free. The fitter leaves out samples below ``TRACK_AMP_THRESHOLD``
  in TRACK and takes ``TRACK_MU`` as its step.
* The gain extremes of the observation unit go to the ILC engine, and its
  alignment updates reach the ``CH_ALIGN_*`` registers through the
  sequencer.
* ``o_pass_abort`` drives the ILC engine's ``i_abort``, and the observation
  unit's ``o_cond_busy`` and the actuators' ``o_drain`` come back to the
  sequencer, which waits for them in the unwind and at the end of a job.
* The observation unit's ``i_cap_use_strobe`` comes from the sequencer, which
  raises it for the reference capture of a job commanded with
  ``JOB_CMD.SLOT_START``.

Ports
-----

``CHAINS`` sets the number of chains.

===================  ===  ========================  ================================================
Port                 Dir  Type                      Description
===================  ===  ========================  ================================================
i_clk, i_rst_n       in   logic                     clock, synchronous reset (active low)
i_job_cmd            in   job_cmd_t                 command from ``JOB_CMD``, one clock
i_ilc_cfg            in   ilc_cfg_t                 ILC parameters of the registers
i_cap_cfg            in   cap_cfg_t                 capture parameters of the registers
i_solver_cfg         in   solver_cfg_t              solver parameters of the registers
i_align              in   align_t [CHAINS]          alignment of every chain
i_margin             in   [15:0]                    ``MARGIN``, unsigned Q4.12
i_nmse_alarm         in   fp32_t                    ``NMSE_ALARM``
i_peak_tolerance     in   [15:0]                    ``PEAK_TOLERANCE``, unsigned Q0.16
i_timer_interval     in   [31:0]                    ``TIMER_INTERVAL``
i_auto_track         in   logic                     ``AUTO_CTRL.TRACK``
i_auto_monitor       in   logic                     ``AUTO_CTRL.MONITOR``
i_auto_chains        in   [CHAINS-1:0]              ``AUTO_CTRL.CHAINS``
i_strobe_timeout     in   [31:0]                    ``STROBE_TIMEOUT``, for the unwind bound check
i_align_fixed        in   logic                     ``ILC_CTRL.ALIGN_FIXED``
o_ilc_cfg            out  ilc_cfg_t                 ILC parameters latched at the job start
o_cap_cfg            out  cap_cfg_t                 capture parameters latched at the job start
o_solver_cfg         out  solver_cfg_t              solver parameters latched at the job start
o_align              out  align_t                   alignment of the job's chain, latched
o_job_status         out  job_status_t              ``JOB_STATUS`` and ``JOB_CLOCKS``
o_log                out  log_entry_t               log entry, one clock
o_job_done           out  logic                     job ended without error, one clock
o_job_error          out  logic                     job ended with an error, one clock
o_nmse_alarm         out  logic                     monitored NMSE above the alarm, one clock
o_nmse               out  nmse_update_t             norms for ``CH_NMSE_*``, one clock
o_noise_energy       out  fp32_t [CHAINS]           noise energy kept for each chain
o_bank_peak          out  peak_power_t [CHAINS][2]  verified peak kept for each chain and bank
o_orx_steer          out  orx_steer_t               chain the running job observes
o_ref_locked         out  logic                     APB writes into REF are refused
i_ref_written        in   logic                     an APB write into REF completed
i_bank_status        in   bank_status_t [CHAINS]    bank manager status
i_act_sel            in   sel_e [CHAINS]            actuator selection of the input stage
i_act_drain          in   [CHAINS-1:0]              actuator drains pairs of the old selection
i_tap                in   tap_stream_t [CHAINS]     chain input taps, for the verified peak
o_job_busy           out  logic                     a job owns ``o_job_chain``
o_job_chain          out  [CHAIN_W-1:0]             chain of the job and of its bank requests
o_job_bypass         out  logic                     bypass requested for the job's chain
o_bank_op            out  bank_op_e                 bank manager request, one clock
i_bank_op_done       in   logic                     answer, the clock after the request
i_bank_op_ok         in   logic                     request accepted
o_src_play           out  [CHAINS-1:0]              actuator source is the playback
o_steer_req          out  logic                     steer request at the job start
i_steer_ready        in   logic                     receiver settled
o_cap_start          out  logic                     capture start, one clock
o_cap_abort          out  logic                     capture abort
o_cap_mode           out  cap_mode_e                capture mode
o_cap_use_strobe     out  logic                     reference capture starts at a slot strobe
o_cap_log2_n         out  [3:0]                     log2 N
o_cap_log2_l         out  [2:0]                     log2 L, zero for reference and live captures
i_cap_busy           in   logic                     capture in progress
i_cap_done           in   logic                     capture done, one clock
i_cap_fail           in   logic                     capture failed, one clock
i_cap_err            in   err_e                     capture failure code
o_align_start        out  logic                     start the alignment estimate, one clock
i_align_busy         in   logic                     alignment estimate running
i_align_done         in   logic                     alignment estimated, one clock
i_align_fail         in   logic                     alignment estimate failed, one clock
i_align_err          in   err_e                     alignment failure code
i_align_update       in   align_update_t            alignment measured by the observation unit
o_align_update       out  align_update_t            alignment and step for ``CH_ALIGN_*``
o_play_start         out  logic                     playback start, one clock
o_play_source        out  cap_mem_e                 REF, PLAY0 or PLAY1
o_play_stop          out  logic                     playback stop, one clock
i_play_new           in   logic                     playback started a signal or buffer
i_play_active        in   logic                     playback running
i_play_buffer        in   cap_mem_e                 memory the playback reads
o_pass_start         out  logic                     pass start, one clock
o_pass_kind          out  ilc_pass_e                init, update, nmse or track
o_pass_iteration     out  [ILC_ITER_W-1:0]          iteration k
o_pass_src           out  cap_mem_e                 PLAY buffer holding u(k)
o_pass_dst           out  cap_mem_e                 PLAY buffer written
o_pass_mode          out  cap_mode_e                averaged or live
o_pass_log2_l        out  [2:0]                     log2 L of the capture read
o_pass_abort         out  logic                     stop the pass and the playback, one clock
i_pass_busy          in   logic                     pass running
i_pass_done          in   logic                     pass done, one clock
i_pass_fail          in   logic                     pass failed, one clock
i_pass_err           in   err_e                     pass failure code
i_cond_busy          in   logic                     conditioned read stream running
i_err_norm           in   fp32_t                    error norm of the last pass
i_ref_norm           in   fp32_t                    reference norm of the last pass
i_auto_step          in   [STEP_W-1:0]              automatic step of the ILC engine
i_auto_step_valid    in   logic                     automatic step computed, one clock
o_gram_start         out  logic                     start the Gram passes, one clock
o_fit_start          out  logic                     start the right-hand side pass, solve and build
o_fit_mode           out  solve_mode_e              identify or track
o_fit_rhs_mem        out  cap_mem_e                 PLAY buffer of the right-hand side
o_fit_abort          out  logic                     stop the fit
i_fit_busy           in   logic                     a fit unit is running
i_fit_writing        in   logic                     the solve or build may write the shadow bank
i_fit_done           in   logic                     shadow bank built, one clock
i_fit_fail           in   logic                     solve failed, one clock
i_fit_err            in   err_e                     solve failure code
i_fit_phase          in   phase_e                   phase of the fit, held with a failure
===================  ===  ========================  ================================================

Assertions
----------

``ozk_seq`` and its leaves check these properties in simulation:

* a job starts only from idle, so one job runs at a time,
* every job that leaves the busy state raises done or error, and only then,
* an unwind reaches idle within 65,536 clocks plus ``CAP_WATCHDOG`` plus
  ``STROBE_TIMEOUT``,
* a commit is requested only after a verification capture of a running trial,
  and only when the candidate's peak meets the floor,
* a decision is started only while the candidate is flipped in, and a
  pooled TRACK goes back to the live set only between its segments,
* a trial is requested only while the shadow window is open and neither the
  solver nor the LUT generator is running,
* one bank request is outstanding at a time and each is answered,
* a capture or pass is started by one sequence at a time,
* the alignment estimate is started only in iteration 1 of an estimating
  IDENTIFY, and its update arrives only for the chain of that job,
* the playback stops only when the chain shows its live selection again.

Verification
------------

``make test-seq_unit`` runs the Macro datapath with two chains against a
plant in the testbench: the DAC output of the observed chain, compressed as
``y = x (1 - 0.2 |x|^2)``, delayed by 5 clocks and quantized to the ORx port.
Traffic is a sum of eight tones inside the band of the Farrow filter at about
-12 dBFS. The coefficient map uses powers 0 to 2 of branch 0. The loop delay
of the plant is 66 samples.

The test runs REF_CAPTURE and then IDENTIFY with ``USE_REF`` (N = 1,024,
K = 2, L = 1) from alignment registers that hold no alignment, with
``AUTO_STEP`` set, ``ILC_INIT_GAIN`` at 0.875 and a search window of lags 58
to 73. It checks that exactly
one estimate was started, that ``CH_ALIGN_DELAY`` reads the plant delay with
``KNOWN`` set, and that ``CH_ALIGN_STEP`` equals
``min(65535, floor((init_gain << 13) / (Jmin + Jmax)))`` formed by the
testbench from the gain extremes and ``ILC_INIT_GAIN``. MONITOR, TRACK and
VERIFY of the shadow bank reloaded through the LUT window (with ``MARGIN``
lowered to 0x0200) then run on the estimated alignment.

With ``ALIGN_FIXED`` set, IDENTIFY must be refused with ``ERR_NO_ALIGNMENT``
while ``KNOWN`` is clear, and once the plant alignment is programmed it must
run without an estimate and leave the ``CH_ALIGN_*`` registers unchanged. An
ABORT 2,500 clocks into an IDENTIFY follows. With ``ALIGN_FIXED`` clear
again, an IDENTIFY whose window (lags 67 to 82) puts the delay on its lower
guard lag must end with ``ERR_OUT_OF_WINDOW``, clear ``KNOWN`` and keep the live bank, and an
ABORT raised while the estimate runs must end the job only after the
estimate is idle. Every step checks the result codes, the interrupts, the
log, the bank states and owners, and the return to traffic.

After the first IDENTIFY and after TRACK the test checks that the
correlator read r from the PLAY buffer that holds u*: PLAY0 for an even K
(u1 sits in PLAY0 and each update pass writes the other buffer) and for
TRACK. A REF_CAPTURE with ``JOB_CMD.SLOT_START``, written 16 clocks after a
slot strobe, must hold the traffic of the next slot from its first sample.

The sequence ends with an ABORT in every phase that IDENTIFY (with the
estimate and its own yd) and TRACK show, sent 3 clocks after the phase
first appears in ``JOB_STATUS``. TRACK runs with the slot strobes of the
traffic stopped and ``STROBE_TIMEOUT`` at 6,000, so its trial and the flips
between its segments wait for the timeout, but the flip back of an ABORT
does not. Each ABORT is timed from the write to the rising ``o_irq`` and
checked against the bound of the interface specification, computed by the
testbench from N and ``LAGS``. Every
phase of either job except FIT, SOLVE and LUT of IDENTIFY, which can hide
under the baseline, must be seen and aborted.

``make test-seq_small`` still expects the Small-cell build to refuse
IDENTIFY and to stay in bypass, so it fails now that the bin fitter is wired
in. In its run IDENTIFY committed with ``ERR_NONE``, and MONITOR through the
committed set gave -49.3 dB against -32.0 dB in bypass.

=========================================  ===========================  =========
Run                                        Result                       Clocks
=========================================  ===========================  =========
IDENTIFY with estimate, N = 1,024, K = 2   committed                    29,577
estimated delay and step                   66.0002, 7,228
NMSE of bypass and candidate               -17.2 dB, -70.0 dB
MONITOR through the committed set          -69.5 dB                     1,191
TRACK, eight pooled segments               ERR_NOT_BETTER, -70.8 dB     46,310
VERIFY of the reloaded IDENTIFY set        committed, -71.1 dB          3,487
IDENTIFY with ALIGN_FIXED, KNOWN clear     ERR_NO_ALIGNMENT
IDENTIFY with ALIGN_FIXED                  committed                    29,451
ABORT during IDENTIFY                      ERR_ABORTED                  2,591
IDENTIFY, delay on the guard lag           ERR_OUT_OF_WINDOW
ABORT during the estimate                  ERR_ABORTED                  4,109
IDENTIFY, N = 8,192, K = 8, L = 16         ERR_CAP_REJECTS              166,737
Small-cell IDENTIFY                        committed
Small-cell MONITOR after IDENTIFY          -49.3 dB
=========================================  ===========================  =========

The Small-cell rows and the row at N = 8,192 are from earlier runs, the
others from ``make test-seq_unit`` on the present tree. An earlier run of
``test-seq_unit`` failed. TRACK now takes longer, so every later job of the
sequence starts at another point of the tone traffic. In that ABORT sweep
the IDENTIFY that should reach PHASE_BASELINE estimated the delay as 65 +
0xFFE8/2^16 samples, one integer below the plant's 66, and its next capture
failed with ``ERR_CAP_REJECTS`` after 17 slip rejections, so PHASE_BASELINE
was never aborted. In the run of the sweep below every phase was aborted
and the testbench passed. The run at N = 8,192 fails in the same way in its first
IDENTIFY (65.9999 samples), before any trial has run.

The clocks from the ABORT write to the interrupt in the sweep were as
follows, against the bound ``256 + W``. They are from ``make test-seq_unit``
on the tree in which ABORT sends ``BANK_OP_STOP``. The run with coverage
took about 110 s of processor time. The target's wall-clock guard is 900 s and
only stops a hung simulator, because the testbench watchdog is the limit of
the run. Runs on a loaded machine took up to 399 s of wall-clock time.

==============  =========================  ========  ========
Job             Phase                      Clocks    Bound
==============  =========================  ========  ========
IDENTIFY        REF                        16        256
IDENTIFY        SETTLE                     93        256
IDENTIFY        INIT                       574       768
IDENTIFY        CAPTURE                    88        256
IDENTIFY        ALIGN                      2,699     14,768
IDENTIFY        UPDATE                     618       768
IDENTIFY        FIT                        46        35,256
IDENTIFY        SOLVE                      13,427    35,256
IDENTIFY        LUT                        1,087     35,256
IDENTIFY        BASELINE                   91        35,256
IDENTIFY        TRIAL                      13        256
IDENTIFY        VERIFY                     43        768
IDENTIFY        DECIDE                     50        256
IDENTIFY        RESTORE                    1         768
TRACK           CAPTURE                    16        256
TRACK           UPDATE                     574       768
TRACK           FIT                        48        35,256
TRACK           SOLVE                      13,564    35,256
TRACK           LUT                        1,087     35,256
TRACK           TRIAL                      13        256
TRACK           VERIFY                     46        768
TRACK           DECIDE                     42        256
TRACK           RESTORE                    1         256
==============  =========================  ========  ========

The run at N = 8,192 captures its own yd and is started by hand with
``+ITERATIONS=8 +LOG2_L=4 +LOG2_N=13 +OWN_REF`` on the same testbench. An
earlier observation unit gave 724,837 clocks for its first IDENTIFY, with
the estimate, and 710,257 clocks for an IDENTIFY with ``ALIGN_FIXED`` set on
a REF loaded by a REF_CAPTURE, against the limit of 800,000. The run
described above could not repeat them. The solve takes about 21,000 clocks
of the 35,000-clock budget for the solve and the build. In the small run it
sets the length of the job, and in the full run it is hidden under the
baseline capture.

``make test-seq_noise`` runs the same testbench with Gaussian noise of
0.005 of full scale rms per component added at the ORx port (about 30 dB
SNR), N = 4,096, L = 4 and the plant alignment programmed. It checks that
the noise energy kept by IDENTIFY, times N, lies within 0.5 dB of the error
energy of a MONITOR run after it, whose distortion lies far below the noise.
The two estimates spread by about 0.12 dB (one standard deviation) at this
N. The run gave -0.079 dB at a MONITOR NMSE of -30.66 dB.

``make test-seq_peak`` runs IDENTIFY with ``USE_REF`` and ``MARGIN`` at
0x0200, so that the peak decides. A set identified at full drive must
commit and keep the largest ``|x|^2`` of REF, read by the testbench through
the capture window, as its peak. With the traffic at half amplitude the next
IDENTIFY must end with ``ERR_LOW_DRIVE``, one log entry and the first set
still live with its peak, and after ``PEAK_TOLERANCE`` is written to 0 the
same job must commit and keep the new peak. The run kept 338,753,258 and
85,955,656, equal to the testbench's figures.

The decision rules are checked at the top level by the tests below.
``identify_low_drive`` commits a set at full drive with a margin of 0 dB and
then runs IDENTIFY at a peak of 0.3 of full scale, which must not commit. Its
scoring script compares the kept peak of the live bank, after both jobs,
with the largest ``I^2 + Q^2`` of the REF that the first job played, and
checks that an ``ERR_LOW_DRIVE`` comes with a played peak below the floor.
``identify_track_noisy`` runs TRACK at 20 dB ORx SNR after a PA step of
0.1 dB and 1 degree, with the traffic 3 dB low until the fit starts, and
fails when a set commits that does not beat the live set's true NMSE by the
margin. Its scoring script compares ``CH_NOISE_ENERGY`` after the first
IDENTIFY (40 dB ORx SNR, L = 4, N = 2,048) with the noise energy that the
plant injects, passed through c and the Farrow filter, and allows four
standard deviations of the estimate.

==============================  ==============================================  ================================
Run                             Result                                          Make target
==============================  ==============================================  ================================
IDENTIFY at 0.3 of full scale   ``ERR_LOW_DRIVE``, full-drive NMSE -54.96 dB    ``test-identify_low_drive``
                                before and after, kept peak 285,856,666 equal
                                to the model, played peak 96,638,897 below
                                the floor 142,928,333
TRACK at 20 dB ORx SNR          ``ERR_NOT_BETTER``, pooled live -20.79 dB,      ``test-identify_track_noisy``
                                candidate -20.82 dB, live set -33.85 dB true,
                                noise energy 3.322e-6 against 3.171e-6
                                (+1.26 standard deviations)
==============================  ==============================================  ================================
