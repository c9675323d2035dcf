Registers
=========

Ozark-DPD is controlled through an APB4 slave with 32-bit data and a 16-bit
byte address. The block decodes address bits 15 to 2 and ignores bits 1
and 0 and ``PPROT``. Registers answer without wait states. Four windows reach
the memories of the block with a bounded number of wait states: the
coefficient sets (theta), the shadow LUTs, the slope tables of the
Small-cell build and the capture memory. The interrupt ``o_irq`` is a level
output, high while any bit of ``IRQ_STATUS`` that is also set in
``IRQ_ENABLE`` is set.

==================  =========================  ==========================================
Address range       Contents                   Mapped part
==================  =========================  ==========================================
0x0000 to 0x00FF    global registers           the offsets listed below
0x0100 to 0x04FF    chain registers            chain ``c`` at ``0x0100 + 0x0100*c``,
                                               ``c`` below CHAINS
0x1000 to 0x17FF    theta window               chains below CHAINS
0x2000 to 0x27FF    slope window               Small-cell build only, chains below CHAINS
0x4000 to 0x7FFF    shadow LUT window          chains below CHAINS, branches below
                                               BRANCHES
0x8000 to 0xFFFF    capture window             all
==================  =========================  ==========================================

Every other address is unmapped. Register offsets, field positions and masks
for both builds are given in the C header ``sw/ozk_dpd_regs.h``.

Transfers
---------

A transfer takes the usual APB4 setup clock and at least one access clock.
A register read returns the value the register held in the setup clock. A
write takes effect at the end of the access clock in which ``PREADY`` is
high, so the new value is seen by the units and by the next read from the
following clock on. A write answered with ``PSLVERR`` changes nothing.
Reads ignore ``PSTRB``.

``PREADY`` is low in every clock in which ``i_rst_n`` is low. The first
transfer after reset may start with its setup clock on the first clock in
which ``i_rst_n`` is high. A transfer that is in progress when the reset is
asserted is lost, and the master must start it again with a setup clock.

=====================  =====================================================
Access                 Wait states
=====================  =====================================================
register               0
refused transfer       0
theta write            0
theta read             2
LUT write              0
LUT read               2
slope write            0
slope read             2
capture read           grant wait + CAP_RD_LATENCY + 2, at most 14
capture write (REF)    2 grant waits + CAP_RD_LATENCY + 3, at most 25
=====================  =====================================================

``CAP_RD_LATENCY`` is 2. The capture request is raised on the clock after
the first access clock. The grant wait counts the clocks from the request to
its grant, so it is 0 when the request is granted at once. The capture
memory grants a background client within 11 clocks of its request, so a
grant wait is at most 10. The theta, LUT and slope windows have fixed wait
states because the register block has priority on their ports.

Access types and byte strobes
-----------------------------

======  ========================================================================
Access  Behaviour
======  ========================================================================
RW      Read and write. Only the strobed bytes change.
RO      Read only. A write is refused with ``ERR_REFUSED_WRITE``, whatever its
        strobes.
W1C     Reads the status. Writing 1 to a bit of a strobed byte clears it.
WO      A write acts on the fields of the strobed bytes. Reads return zero.
WC      Read-only counter. A write with at least one byte strobed clears it.
======  ========================================================================

Bits not listed in a register are reserved. They read zero and are ignored
on write. The reset column gives the value after reset, where "build" means
the build parameter.

``PSTRB`` is honoured by every register as follows. A write with
``PSTRB`` = 0 changes nothing. It is checked like any other write to the
same address, so it is refused where that write would be (a read-only
register, ``JOB_CMD``, a window, or a chain register that is closed at the
time).

===============================  ===============================================
Register or window               Effect of a partial write
===============================  ===============================================
RW registers                     The strobed bytes are merged into the register.
                                 A range check (listed with the register) is
                                 applied to the merged value.
``IRQ_STATUS``                   Bits 3 to 0 clear only with byte 0 strobed.
``LOG_STATUS``                   ``OVERFLOW`` clears only with byte 1 strobed.
``JOB_CMD``                      Bytes not strobed are taken as zero. Without
                                 byte 0 the job code is 0, so the write answers
                                 ``PSLVERR`` and is logged with
                                 ``ERR_REFUSED_WRITE``. ``USE_REF`` and
                                 ``SLOT_START`` are 0 unless byte 1 is strobed.
``CH_CTRL``                      ``DPD_EN`` and ``DISCARD`` act only with byte 0
                                 strobed. Without it the write does nothing.
WC counters                      Cleared by any write with at least one strobed
                                 byte.
theta, LUT, slope and capture    A write must strobe all four bytes, otherwise
windows                          it is refused with ``ERR_REFUSED_WRITE``.
===============================  ===============================================

Global registers
----------------

Identification and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - 31:0
     - ID
     - RO
     - 0x4F5A4450
     - Reads 0x4F5A4450.
   * - 0x0004
     - BUILD
     - 3:0
     - BUILD
     - RO
     - build
     - 0 Macro, 1 Small-cell.
   * -
     -
     - 7:4
     - CHAINS
     - RO
     - build
     - Number of chains (4 or 2).
   * -
     -
     - 15:8
     - BRANCHES
     - RO
     - build
     - LUT branches per chain (12 or 1).
   * -
     -
     - 23:16
     - ORX_WIDTH
     - RO
     - build
     - ORx port sample width (14 or 10).
   * - 0x0010
     - IRQ_STATUS
     - 0
     - JOB_DONE
     - W1C
     - 0
     - A job ended without error.
   * -
     -
     - 1
     - JOB_ERROR
     - W1C
     - 0
     - A job ended with an error or was aborted.
   * -
     -
     - 2
     - NMSE_ALARM
     - W1C
     - 0
     - A monitored NMSE exceeded NMSE_ALARM.
   * -
     -
     - 3
     - LOG_OVERFLOW
     - W1C
     - 0
     - An error log entry was dropped because the log was full.
   * - 0x0014
     - IRQ_ENABLE
     - 3:0
     - ENABLE
     - RW
     - 0
     - o_irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

Jobs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0020
     - JOB_CMD
     - 2:0
     - JOB
     - WO
     - 0
     - Job code (job_e): 1 REF_CAPTURE, 2 IDENTIFY, 3 TRACK, 4 MONITOR, 5 VERIFY, 7 ABORT.
   * -
     -
     - 5:4
     - CHAIN
     - WO
     - 0
     - Chain the job works on. Ignored for ABORT.
   * -
     -
     - 8
     - USE_REF
     - WO
     - 0
     - IDENTIFY uses the REF already loaded for this chain instead of capturing its own.
   * -
     -
     - 9
     - SLOT_START
     - WO
     - 0
     - The job's own capture of REF starts at the next valid pair with a slot strobe instead of the next valid pair.
   * - 0x0024
     - JOB_STATUS
     - 0
     - BUSY
     - RO
     - 0
     - A job runs.
   * -
     -
     - 6:4
     - JOB
     - RO
     - 0
     - Job code.
   * -
     -
     - 9:8
     - CHAIN
     - RO
     - 0
     - Chain.
   * -
     -
     - 15:12
     - PHASE
     - RO
     - 0
     - Phase (phase_e).
   * -
     -
     - 20:16
     - RESULT
     - RO
     - 0
     - Error code of the last job that ended (err_e), 0 on success and while a job runs.
   * -
     -
     - 27:24
     - ITERATION
     - RO
     - 0
     - k during the iterations of IDENTIFY, 0 from its PHASE_INIT, and otherwise the last value.
   * - 0x0028
     - JOB_CLOCKS
     - 31:0
     - CLOCKS
     - RO
     - 0
     - Clock count.

A write of ``JOB_CMD`` passes the command to the sequencer on the clock after
the access. ``JOB`` must be a listed code and, except for ABORT, ``CHAIN``
must be below CHAINS, otherwise the write is refused with
``ERR_REFUSED_WRITE``. A command other than ABORT while ``JOB_STATUS.BUSY`` is
set is refused with ``ERR_BUSY``. The sequencer itself refuses a job that its
own state does not allow (for example TRACK while the live bank's theta-valid
flag is clear, or IDENTIFY with ``USE_REF`` and no REF loaded for the chain).
Such a write is accepted on the bus, and the job ends at once with
``JOB_ERROR`` and one log entry. The start checks are listed in the sequencer
description.

``JOB_STATUS.BUSY`` reads 1 from the first clock after an accepted ``JOB_CMD``
write other than ABORT, so a read that follows the write directly already
shows it set. It reads 0 again when the job has ended, at the time given with
the ABORT bound in the interface specification. ``RESULT`` reads 0 while
``BUSY`` is set. From the clock ``BUSY`` reads 0 it holds the code of the job
that ended, until the next job starts. ``JOB_CLOCKS``
is the clock in which ``o_irq`` rises less the access clock of the
``JOB_CMD`` write, less 2, and holds that value until the next job starts.
``JOB`` and ``CHAIN`` show the new job from the second clock after the access,
so the read right after the write may still show the previous ones.

REF_CAPTURE, and IDENTIFY or VERIFY without ``USE_REF``, capture the chain
input into REF from the next valid pair after the capture starts. With
``SLOT_START`` set the capture starts instead at the next valid pair that
carries ``i_tx_slot``, so REF sample 0 is the first sample of a slot. A
chain whose slot strobes have stopped then fails the capture on
``CAP_WATCHDOG``. The bit has no effect on live and averaged captures.

Identification and tracking settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0030
     - ILC_CTRL
     - 3:0
     - ITERATIONS
     - RW
     - 8
     - Iterations K, 1 to 15.
   * -
     -
     - 4
     - GAIN_LAW
     - RW
     - 0
     - 0 linear law, 1 instantaneous-gain law.
   * -
     -
     - 5
     - AUTO_STEP
     - RW
     - 0
     - 1 sets the step to 2 g/(Jmin+Jmax) from the measured gains, g the init gain.
   * -
     -
     - 6
     - ALIGN_FIXED
     - RW
     - 0
     - 1 makes IDENTIFY use the programmed CH_ALIGN_* values, 0 makes it estimate the alignment.
   * -
     -
     - 10:8
     - LOG2_L
     - RW
     - 4
     - Repetitions averaged per capture, L = 2^LOG2_L, 0 to 6.
   * -
     -
     - 15:12
     - LOG2_N
     - RW
     - 13
     - Capture length, N = 2^LOG2_N samples, 10 to 13.
   * - 0x0034
     - ILC_STEP
     - 15:0
     - STEP
     - RW
     - 0x2000
     - Step beta of the instantaneous-gain law, unsigned Q3.13 (1.0 is 0x2000). The linear-law step gamma is the chain's CH_ALIGN_STEP.
   * - 0x0038
     - ILC_RHO
     - 15:0
     - RHO
     - RW
     - 0x2000
     - Divergence factor rho, unsigned Q4.12 (1.0 is 0x1000).
   * - 0x003C
     - ILC_INIT_GAIN
     - 15:0
     - INIT_GAIN
     - RW
     - 0x2000
     - 1/gavg for u1 = yd/gavg, unsigned Q3.13 (1.0 is 0x2000).
   * - 0x0040
     - ILC_AMP_THRESHOLD
     - 15:0
     - THRESHOLD
     - RW
     - 0x0400
     - Magnitude, LSB of a sample. The gain law falls back to the linear law below it, and the gain extremes leave out samples below it.
   * - 0x0044
     - ILC_PA_MAX
     - 15:0
     - PA_MAX
     - RW
     - 0x7FFF
     - Magnitude, LSB of a sample.
   * - 0x004C
     - TRACK_AMP_THRESHOLD
     - 15:0
     - THRESHOLD
     - RW
     - 0x0400
     - Magnitude, LSB of a sample. Samples below it are left out of the tracking update.

An ``ILC_CTRL`` write is refused when the merged value has ``ITERATIONS`` of
0, ``LOG2_L`` above 6 or ``LOG2_N`` outside 10 to 13, and the register keeps
its value.

``ILC_AMP_THRESHOLD`` serves the ILC engine and the gain extremes of the
alignment estimate. ``TRACK_AMP_THRESHOLD`` serves only the bin fitter of the
Small-cell build, which leaves every sample of a TRACK whose magnitude lies
below it out of the node sums. Both reset to 0x0400 (1/32 of full scale).

Observation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0050
     - CAP_CTRL
     - 1:0
     - ORX_SELECT
     - RW
     - 0
     - Chain driven on o_orx_sel while no job steers the ORx.
   * - 0x0054
     - CAP_SETTLE
     - 15:0
     - SETTLE
     - RW
     - 0x0100
     - Clocks.
   * - 0x0058
     - CAP_WATCHDOG
     - 31:0
     - WATCHDOG
     - RW
     - 0x00100000
     - Clocks a capture may take before it fails.
   * - 0x005C
     - CAP_REJECT_LIMIT
     - 7:0
     - LIMIT
     - RW
     - 0x10
     - Repetitions.
   * - 0x0060
     - CAP_BLANK_THRESHOLD
     - 31:0
     - THRESHOLD
     - RW
     - 0x00001000
     - Mean power of a 256-sample block, in LSB squared of the 14-bit sample in both builds, below which the repetition counts as blanked.
   * - 0x0064
     - CAP_SLIP_COHERENCE
     - 15:0
     - COHERENCE
     - RW
     - 0x4000
     - Coherence of the largest of the three slip lags, unsigned Q1.15, below which the slip check does not decide.
   * - 0x0068
     - CAP_WINDOW_PAGE
     - 2:0
     - MEM
     - RW
     - 0
     - Memory shown in the capture window (cap_mem_e): 0 REF, 1 PLAY0, 2 PLAY1, 3 OBS0, 4 OBS1.
   * -
     -
     - 8
     - PAGE
     - RW
     - 0
     - Sample index bit 12 of the window.
   * - 0x006C
     - CAP_SEARCH_WINDOW
     - 9:0
     - START
     - RW
     - 1
     - First lag searched.
   * -
     -
     - 24:16
     - LAGS
     - RW
     - 128
     - Number of lags searched, 1 to 256.
   * - 0x0098
     - CAP_REJECTS
     - 7:0
     - OVERRANGE
     - RO
     - 0
     - Repetitions with a valid ORx pair flagged overrange.
   * -
     -
     - 15:8
     - GAP
     - RO
     - 0
     - Repetitions with a gap in ORx valid.
   * -
     -
     - 23:16
     - BLANKING
     - RO
     - 0
     - Repetitions with a 256-sample block below CAP_BLANK_THRESHOLD.
   * -
     -
     - 31:24
     - SLIP
     - RO
     - 0
     - Repetitions rejected as a delay slip.

A ``CAP_CTRL`` write with ``ORX_SELECT`` not below CHAINS, a
``CAP_WINDOW_PAGE`` write with ``MEM`` above 4, and a ``CAP_SEARCH_WINDOW``
write with ``LAGS`` of 0 or above 256 are refused, and the register keeps its
value.

``CAP_CTRL.ORX_SELECT`` drives ``o_orx_sel`` while no job steers the
observation receiver. A running job that observes a chain steers it to that
chain and hands it back to ``ORX_SELECT`` when it ends. The field itself is
never changed by a job.

An IDENTIFY with ``ILC_CTRL.ALIGN_FIXED`` clear estimates the alignment on its
first averaged capture. The delay search covers the lags ``START`` to
``START + LAGS - 1`` of ``CAP_SEARCH_WINDOW``, and the result is written into
the ``CH_ALIGN_*`` registers of the chain (with ``CH_ALIGN_STEP`` as well when
``ILC_CTRL.AUTO_STEP`` is set). A failed estimate clears
``CH_ALIGN_DELAY.KNOWN``. With ``ALIGN_FIXED`` set, IDENTIFY uses the values
written by software, as TRACK, MONITOR and VERIFY always do.

Fit and decision
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0070
     - SOLVER_LOADING
     - 31:0
     - LOADING
     - RW
     - 0x358637BD
     - FP32, default 1.0e-6.
   * - 0x0074
     - SOLVER_COND_LIMIT
     - 31:0
     - LIMIT
     - RW
     - 0x4A095440
     - FP32 in the units of the pivot-ratio estimate, default 2.25e6.
   * - 0x0078
     - SOLVER_NORM_LIMIT
     - 31:0
     - LIMIT
     - RW
     - 0x42800000
     - FP32, limit of the norm in the balanced basis, default 64.0.
   * - 0x007C
     - TRACK_MU
     - 31:0
     - MU
     - RW
     - 0x3F000000
     - FP32, default 0.5.
   * - 0x0080
     - MARGIN
     - 15:0
     - MARGIN
     - RW
     - 0x1425
     - M = 10^(margin/10) as unsigned Q4.12 (0x1425 is 1 dB). A candidate commits when NMSE_cand x M <= NMSE_live.
   * - 0x0090
     - NMSE_ALARM
     - 31:0
     - THRESHOLD
     - RW
     - 0x3C23D70A
     - FP32 ratio, default 0.01 (-20 dB).
   * - 0x0094
     - PEAK_TOLERANCE
     - 15:0
     - FLOOR
     - RW
     - 0x8000
     - Fraction of the live bank's verified peak power, unsigned Q0.16 (0x8000 is -3 dB). A candidate whose verified peak power is below it is rolled back with ERR_LOW_DRIVE. 0 accepts any drive.
   * - 0x009C
     - CORR_SAT_COUNT
     - 15:0
     - COUNT
     - RO
     - 0
     - Saturating count, stops at 65535. Reads zero in the Small-cell build.

``MARGIN`` is used by cross-multiplying the norms. A candidate is committed
when ``CAND_ERR x LIVE_REF x M <= LIVE_ERR x CAND_REF``, with the norms of the
verification and baseline captures.

``PEAK_TOLERANCE`` compares the verified peak of a candidate with that of
the live bank, as the sequencer description defines it. A set verified at
lower drive is accepted on purpose by writing 0 before the job starts.

``CORR_SAT_COUNT`` shows the correlator's count of samples in which at least
one column value saturated. It covers the last correlator run of IDENTIFY or
TRACK, whichever chain that was, is cleared when the next run starts and stops
at 65535. A nonzero count means that a basis column clipped, so the Gram
matrix of that run is distorted. In the Small-cell build the ``SOLVER_*``
registers have no effect and ``CORR_SAT_COUNT`` reads zero.

Swaps and automatic jobs
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0084
     - STROBE_TIMEOUT
     - 31:0
     - TIMEOUT
     - RW
     - 0x00096000
     - Clocks after an arm before the change is applied without a strobe, 0 disables.
   * - 0x0088
     - TIMER_INTERVAL
     - 31:0
     - INTERVAL
     - RW
     - 0x00EA6000
     - Clocks between two automatic visits, 0 stops the visits.
   * - 0x008C
     - AUTO_CTRL
     - 0
     - TRACK
     - RW
     - 0
     - Run TRACK on the visited chain.
   * -
     -
     - 1
     - MONITOR
     - RW
     - 0
     - Run MONITOR on the visited chain.
   * -
     -
     - 11:8
     - CHAINS
     - RW
     - all
     - Chains visited in turn. Bits of absent chains read zero.

``STROBE_TIMEOUT`` is read by every actuator directly and is not latched by
jobs. A write applies at once, also to a change already pending, whose
timeout counts from its own arm.

The interval timer runs while ``AUTO_CTRL.TRACK`` or ``AUTO_CTRL.MONITOR`` is
set and is held at zero while both are clear. It counts every clock, during
jobs as well, and is not restarted by a job. The first visit is offered
``TIMER_INTERVAL + 1`` clocks after the access clock of the ``AUTO_CTRL``
write that sets the first of the two bits, and the next ones every
``TIMER_INTERVAL`` clocks after that. A ``TIMER_INTERVAL`` write applies to
the running count at once, and 0 stops the visits. Each visit goes to the
next chain of ``AUTO_CTRL.CHAINS`` after the one offered last, starting from
the lowest after reset. A visit that the sequencer cannot take (a job runs,
REF holds a pending load, or neither TRACK nor MONITOR is possible on the
chain) is skipped, and that chain still counts as offered. The choice of the
job is described in the sequencer description.

Error log
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x00A0
     - LOG_STATUS
     - 4:0
     - COUNT
     - RO
     - 0
     - Entries held, 0 to 16.
   * -
     -
     - 8
     - OVERFLOW
     - W1C
     - 0
     - An entry was dropped because the log was full.
   * - 0x00A4
     - LOG_DATA
     - 4:0
     - CODE
     - RO
     - 0
     - Error code (err_e).
   * -
     -
     - 9:8
     - CHAIN
     - RO
     - 0
     - Chain.
   * -
     -
     - 15:12
     - PHASE
     - RO
     - 0
     - Job phase (phase_e) when the error was logged.
   * -
     -
     - 31
     - VALID
     - RO
     - 0
     - 1 when an entry was returned, 0 when the log was empty.

Job parameters
~~~~~~~~~~~~~~

The job parameters are ``ILC_CTRL`` to ``TRACK_AMP_THRESHOLD``,
``CAP_SETTLE`` to ``CAP_SLIP_COHERENCE``, ``SOLVER_*``, ``TRACK_MU``,
``MARGIN``, ``NMSE_ALARM`` and ``PEAK_TOLERANCE``, together with the
alignment of the job's chain. They are latched on the clock the job starts. A write during a job is
accepted and takes effect at the next job. The datapath configuration of the
job's chain cannot change during the job, because writes to it are refused.

Chain registers
---------------

The chain registers of chain ``c`` sit at ``0x0100 + 0x0100*c`` plus the
offset below. In the Small-cell build only ``CH_BRANCH_CFG`` of branch 0
is mapped. The ``CH_COEFF_MAP`` words are mapped in both builds. In the
Small-cell build their value is not used, but a write is checked and empties
the banks as in the Macro build.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x00
     - CH_CTRL
     - 0
     - DPD_EN
     - RW
     - 0
     - 1 enables DPD onto the most recently committed bank, 0 selects bypass. Reads the selection the chain settles on.
   * -
     -
     - 1
     - DISCARD
     - WO
     - 0
     - 1 empties the shadow bank and clears its owner and theta-valid flag. Reads 0.
   * - 0x04
     - CH_STATUS
     - 1:0
     - LIVE
     - RO
     - 0
     - Live selection (sel_e): 0 bypass, 1 bank 0, 2 bank 1.
   * -
     -
     - 3:2
     - SELECTION
     - RO
     - 0
     - Selection of the pair at the actuator input stage (sel_e).
   * -
     -
     - 5:4
     - BANK0_STATE
     - RO
     - 0
     - Bank 0 state (bank_state_e): 0 empty, 1 loaded, 2 committed.
   * -
     -
     - 7:6
     - BANK1_STATE
     - RO
     - 0
     - Bank 1 state.
   * -
     -
     - 9:8
     - BANK0_OWNER
     - RO
     - 0
     - Bank 0 owner (owner_e): 0 none, 1 APB, 2 job.
   * -
     -
     - 11:10
     - BANK1_OWNER
     - RO
     - 0
     - Bank 1 owner.
   * -
     -
     - 13:12
     - TRIAL
     - RO
     - 0
     - Trial state (trial_e): 0 idle, 1 armed, 2 running, 3 rolling.
   * -
     -
     - 14
     - SHADOW
     - RO
     - 0
     - Shadow bank index.
   * -
     -
     - 15
     - ARMED
     - RO
     - 0
     - A change of selection is pending.
   * -
     -
     - 16
     - DRAIN
     - RO
     - 0
     - The actuator drains pairs of the previous selection.
   * -
     -
     - 17
     - THETA_VALID0
     - RO
     - 0
     - Bank 0 LUT was built from its theta.
   * -
     -
     - 18
     - THETA_VALID1
     - RO
     - 0
     - Bank 1 LUT was built from its theta.
   * -
     -
     - 19
     - HOLD
     - RO
     - 0
     - An enable or disable is held.
   * -
     -
     - 20
     - HOLD_ENABLE
     - RO
     - 0
     - Value of the held enable or disable, 0 while HOLD is clear.
   * -
     -
     - 21
     - JOB
     - RO
     - 0
     - A job owns the chain.
   * -
     -
     - 22
     - SLOPE_VALID0
     - RO
     - 0
     - Bank 0 holds a complete slope table (Small-cell build, 0 in the Macro build).
   * -
     -
     - 23
     - SLOPE_VALID1
     - RO
     - 0
     - Bank 1 holds a complete slope table (Small-cell build, 0 in the Macro build).

``CH_CTRL.DPD_EN`` reads 1 when the selection the chain settles on outside
jobs is a bank. It follows a held enable or disable, then an armed one, then
the live selection. Every write of ``CH_CTRL`` with byte 0 strobed is an
enable (``DPD_EN`` = 1) or a disable (``DPD_EN`` = 0) request, so a write
that sets ``DISCARD`` must carry ``DPD_EN`` at the value software wants to
keep. A request for the selection that is already live does nothing. While
a job owns the chain, a trial is in progress or a change is armed, every
request is accepted and held (``HOLD``), and a later request replaces it.
Otherwise an enable while no bank is committed is refused with
``ERR_NO_COMMITTED``. A held enable that finds no committed bank when it is
applied is dropped and logged with ``ERR_NO_COMMITTED`` and PHASE_IDLE, with
no ``PSLVERR`` because its write was accepted. ``HOLD_ENABLE`` reads 0 while
``HOLD`` is clear. The full rules of enable, disable and the banks are given in the bank
manager description.

``CH_CTRL.DISCARD`` empties the shadow bank and clears its owner and
theta-valid flag. It is refused like an APB write into the shadow bank, and
with ``ERR_OWNED_STORE`` while a job owns the chain. A refused ``CH_CTRL``
write is refused as a whole, so its ``DPD_EN`` is not applied either.

``SLOPE_VALID0`` and ``SLOPE_VALID1`` tell whether a bank holds a complete
slope table, which a TRACK of the Small-cell build needs in its live bank.
The rules that set and clear them are given with the slope window. Both
always read 0 in the Macro build.

Limiter and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x08
     - CH_PEAK_LIMIT
     - 15:0
     - LIMIT
     - RW
     - 0x7FFF
     - Output magnitude limit, LSB of a sample.
   * - 0x0C
     - CH_GUARD_COUNT
     - 31:0
     - COUNT
     - WC
     - 0
     - Valid pairs clipped by the guard stage, saturating.
   * - 0x10
     - CH_TIMEOUT_COUNT
     - 31:0
     - COUNT
     - WC
     - 0
     - Selection changes applied on the strobe timeout, saturating.
   * - 0x14
     - CH_LUT_SAT_COUNT
     - 31:0
     - COUNT
     - WC
     - 0
     - LUT entries saturated by the LUT generator or nodes saturated by the bin fitter, saturating.

``CH_PEAK_LIMIT`` takes effect at the actuator's limiter input and guard
stage on the clock after the access completes, in the middle of traffic as
well.

The three counters saturate at 0xFFFFFFFF. A clearing write and an event in
the same clock leave the counter at 1. A guard clip counts in the clock in
which its pair is on ``o_dac_pair``, and a change applied on the timeout in
the clock after the pair that takes it was presented.

Alignment
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x20
     - CH_ALIGN_DELAY
     - 9:0
     - DELAY
     - RW
     - 0
     - Delay in samples.
   * -
     -
     - 31
     - KNOWN
     - RW
     - 0
     - Alignment is known. IDENTIFY measures it unless ILC_CTRL.ALIGN_FIXED is set.
   * - 0x24
     - CH_ALIGN_FRAC
     - 15:0
     - FRAC
     - RW
     - 0
     - Fraction of a sample, unsigned Q0.16.
   * - 0x28
     - CH_ALIGN_GAIN_I
     - 23:0
     - GAIN_I
     - RW
     - 0
     - Signed, in the observation unit format.
   * - 0x2C
     - CH_ALIGN_GAIN_Q
     - 23:0
     - GAIN_Q
     - RW
     - 0
     - Signed, in the observation unit format.
   * - 0x30
     - CH_ALIGN_STEP
     - 15:0
     - STEP
     - RW
     - 0
     - Linear-law step gamma, unsigned Q3.13, as ILC_STEP.
   * - 0x34
     - CH_LOOP_GAIN
     - 15:0
     - JMIN
     - RO
     - 0
     - Smallest normalized loop gain Jmin, unsigned Q4.12.
   * -
     -
     - 31:16
     - JMAX
     - RO
     - 0
     - Largest normalized loop gain Jmax, unsigned Q4.12.

The alignment registers hold the loop alignment that the observation unit
measured for the chain, and software can preload them. Writing them while a
job owns the chain is refused with ``ERR_OWNED_STORE``. ``KNOWN`` is cleared
at reset, and the observation unit sets or clears it with every
measurement. The delay is counted in samples from the actuator input stage,
one clock after the chain input port, to the ORx port. A pair presented on
``i_tx_pair`` (or played back) in clock t whose observation arrives on
``i_orx_pair`` in clock t + T therefore has ``DELAY = 2(T - 1)``. The same
value serves averaged and live captures.

``CH_LOOP_GAIN`` holds the loop gain extremes that the last alignment
estimate of the chain measured, the same words from which the automatic step
``2 * ILC_INIT_GAIN / (Jmin + Jmax)`` is divided. Every estimate that completes with at least
one sample at or above ``ILC_AMP_THRESHOLD`` writes both fields, whether or
not ``ILC_CTRL.AUTO_STEP`` is set. A failed estimate, or one that finds no
such sample, leaves the register as it was. The update passes of an
identification with the linear law take ``JMAX`` for their step bound (ILC
engine description, Divergence), so with ``ALIGN_FIXED`` set the bound uses
the last estimate of the chain, and a zero ``JMAX`` leaves the bound out.

NMSE norms
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x40
     - CH_NMSE_LIVE_ERR
     - 31:0
     - NORM
     - RO
     - 0
     - FP32.
   * - 0x44
     - CH_NMSE_LIVE_REF
     - 31:0
     - NORM
     - RO
     - 0
     - FP32.
   * - 0x48
     - CH_NMSE_CAND_ERR
     - 31:0
     - NORM
     - RO
     - 0
     - FP32.
   * - 0x4C
     - CH_NMSE_CAND_REF
     - 31:0
     - NORM
     - RO
     - 0
     - FP32.

The live pair is written by the baseline capture of IDENTIFY and VERIFY and
by the live capture of TRACK and MONITOR, the candidate pair by every
verification capture. Both words of a pair change on the same clock.

Decision state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x50
     - CH_NOISE_ENERGY
     - 31:0
     - ENERGY
     - RO
     - 0
     - ORx noise energy per sample eta, FP32, in the units of the NMSE norms.
   * - 0x54
     - CH_PEAK_BANK0
     - 31:0
     - PEAK
     - RO
     - 0
     - Verified peak power of bank 0, unsigned integer (full scale is 2^30).
   * - 0x58
     - CH_PEAK_BANK1
     - 31:0
     - PEAK
     - RO
     - 0
     - Verified peak power of bank 1, as CH_PEAK_BANK0.

These registers show the values that the sequencer keeps for the decision,
as the sequencer description defines them. ``CH_NOISE_ENERGY`` is the noise
energy that a TRACK of the chain subtracts from its pooled norms. It is
replaced by every IDENTIFY and VERIFY of the chain with L of 2 or more,
whether the candidate commits or not. ``CH_PEAK_BANK0`` and
``CH_PEAK_BANK1`` hold the largest ``I^2 + Q^2`` at the chain input during
the verification that last committed each bank. The decision reads only the
value of the live bank. The value of an empty or loaded bank is left from
its last commit and is not used.

Datapath configuration
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 7 15 7 11 41

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x80
     - CH_BRANCH_CFG
     - 3:0
     - DELAY
     - RW
     - 0
     - Delay m_k in samples. Branch k is at offset 0x80 + 4k.
   * -
     -
     - 11:8
     - LAG
     - RW
     - 0
     - Lag g_k in samples. Refused when m_k + g_k > 15.
   * - 0xC0
     - CH_COEFF_MAP
     - 3:0
     - BRANCH
     - RW
     - 0
     - Branch the coefficient feeds. Bits 7 to 0 hold coefficient 4w of word w at offset 0xC0 + 4w, bytes 1 to 3 coefficients 4w + 1 to 4w + 3 in the same layout.
   * -
     -
     - 6:4
     - POWER
     - RW
     - 0
     - Power p of the basis term ``|x|^(2p)``.
   * -
     -
     - 7
     - ENABLE
     - RW
     - 0
     - Coefficient used.

A write to ``CH_BRANCH_CFG`` or ``CH_COEFF_MAP`` is accepted only while the
chain's live selection is bypass, no job owns the chain, no trial is in
progress, no change is armed or pending at the actuator, and the actuator is
not draining. An accepted write with at least one byte strobed empties both
banks of the chain and their theta, even when the value does not change. A
``CH_BRANCH_CFG`` write with delay plus lag above 15 is refused, and so is a
``CH_COEFF_MAP`` write that enables an entry whose branch is not below
BRANCHES. Both checks apply to the value merged with the strobed bytes.

``CH_BRANCH_CFG`` of branch ``k`` sits at offset ``0x80 + 4k``, ``k`` below
BRANCHES, with ``DELAY`` in bits 3 to 0 and ``LAG`` in bits 11 to 8.
``CH_COEFF_MAP`` is eight words at ``0xC0 + 4w``, ``w`` from 0 to 7. Byte
``j`` of word ``w`` holds the entry of coefficient ``4w + j`` with
``BRANCH`` in its bits 3 to 0, ``POWER`` in bits 6 to 4 and ``ENABLE`` in
bit 7, so coefficient ``n`` uses bits ``8(n mod 4) + 7`` to
``8(n mod 4)`` of word ``n >> 2``.

Codes
-----

The job codes are those of ``JOB_CMD.JOB`` above. The phase codes appear
in ``JOB_STATUS.PHASE`` and ``LOG_DATA.PHASE``.

====  ========  ====  ========  ====  ========
Code  Phase     Code  Phase     Code  Phase
====  ========  ====  ========  ====  ========
0     IDLE      5     ALIGN     10    BASELINE
1     REF       6     UPDATE    11    TRIAL
2     SETTLE    7     FIT       12    VERIFY
3     INIT      8     SOLVE     13    DECIDE
4     CAPTURE   9     LUT       14    RESTORE
====  ========  ====  ========  ====  ========

The phases of each job, and those shown by the Small-cell build, are
described in the sequencer description.

====  =======================  ==============================================
Code  Error                    Meaning
====  =======================  ==============================================
0     ``ERR_NONE``             job ended without error
1     ``ERR_BUSY``             command written while a job runs
2     ``ERR_REFUSED_WRITE``    unmapped write, read-only register, value out
                               of range, partial window write, closed window
3     ``ERR_OWNED_STORE``      store owned by a job or holding an unused load
4     ``ERR_NO_COMMITTED``     DPD enable or TRACK without a committed set
5     ``ERR_CAP_REJECTS``      capture failed on its reject limit
6     ``ERR_CAP_WATCHDOG``     capture failed on its watchdog
7     ``ERR_OUT_OF_WINDOW``    delay peak on a guard lag of the search window
8     ``ERR_DIVERGED``         second divergence of an identification
9     ``ERR_PIVOT``            non-positive pivot, or no node filled by the
                               bin fitter
10    ``ERR_CONDITION``        condition estimate above ``SOLVER_COND_LIMIT``
11    ``ERR_NORM``             coefficient norm above ``SOLVER_NORM_LIMIT``
12    ``ERR_NOT_BETTER``       candidate rolled back by the decision
13    ``ERR_ABORTED``          job stopped by ABORT
14    ``ERR_STROBE_TIMEOUT``   unused, never logged
15    ``ERR_LUT_SATURATED``    unused, never logged
16    ``ERR_NO_REF``           ``USE_REF`` with no REF loaded for the chain
17    ``ERR_NO_ALIGNMENT``     alignment not known, or no valid slope table
                               for a Small-cell TRACK
18    ``ERR_LOW_DRIVE``        candidate verified at a peak below
                               ``PEAK_TOLERANCE`` of the live set's
====  =======================  ==============================================

A change of selection applied on the strobe timeout and a LUT entry
saturated by the LUT generator or the bin fitter are counted in
``CH_TIMEOUT_COUNT`` and ``CH_LUT_SAT_COUNT`` only. Neither writes a log
entry or raises an interrupt, and a saturated entry changes neither the
verification nor the result of the job. Codes 14 and 15 are therefore never
logged.

Interrupt
---------

``IRQ_STATUS`` has four sources. A bit is set on the clock after its event,
and ``o_irq`` is high from that clock on while the bit is set and enabled.
A W1C write and an event of the same bit in one clock leave the bit set.
Writing ``IRQ_ENABLE`` changes ``o_irq`` on the clock after the access.

==============  ==============================================================
Bit             Event
==============  ==============================================================
JOB_DONE        a job ends with ``RESULT`` = ``ERR_NONE``
JOB_ERROR       a job ends with any other result, including a job refused by
                the sequencer at its start and an ABORT
NMSE_ALARM      a MONITOR finds ``err > ref x NMSE_ALARM``
LOG_OVERFLOW    an error log entry is dropped because the log is full
==============  ==============================================================

A job sets exactly one of ``JOB_DONE`` and ``JOB_ERROR`` when it ends. A
command refused on the bus (``PSLVERR``) starts no job and sets neither.
An ABORT with no job running and a skipped automatic visit set no bit.

Error log
---------

The log holds up to 16 entries of code, chain and phase in the order they
were added. Three units add entries: the register block (writes answered
with ``PSLVERR``), the bank manager (a rollback, a held enable dropped for
want of a committed bank) and the sequencer (every job that ends with an
error, and the start checks). Each failure is logged once.

A read of ``LOG_DATA`` returns the oldest entry with ``VALID`` set and
removes it. A read of an empty log returns zero and removes nothing. The
log is emptied only by reading it and by reset. ``LOG_STATUS.COUNT`` gives
the number of entries held.

An entry that finds the log full is dropped and sets both
``LOG_STATUS.OVERFLOW`` and ``IRQ_STATUS.LOG_OVERFLOW``. The two bits are
cleared separately, each by writing 1 to it. A clearing write and a drop in
the same clock leave the bit set.

Entries that arrive in the same clock are added in this order: register
block, bank manager, sequencer. When the log fills up in that clock, the
entries later in this order are the ones dropped. A read that removes an
entry in the same clock makes room for one more, and the new entries are
placed behind the remaining ones.

Windows
-------

Theta window
~~~~~~~~~~~~

The theta window holds the coefficient set of each bank as FP32 words. The
address of a word is

``0x1000 + chain*0x200 + bank*0x100 + coefficient*8 + part*4``

with ``part`` 0 for the real part and 1 for the imaginary part. Both banks can
be read. A write goes only to the chain's shadow bank (``CH_STATUS.SHADOW``),
and a write to the other bank is refused with ``ERR_REFUSED_WRITE``. A read of
an empty bank returns zero. A read of a coefficient that was not written
since the bank was last emptied returns an undefined value.

Shadow LUT window
~~~~~~~~~~~~~~~~~

The shadow LUT window reaches the LUT nodes of the chain's shadow bank. The
address of node ``node`` of branch ``branch`` is

``0x4000 + chain*0x1000 + branch*0x100 + node*4``

and the word holds the node's I value in bits 31 to 16 and its Q value in
bits 15 to 0, both signed Q3.13. A write goes to the shadow bank through the
bank manager. A read returns the node of the bank that ``CH_STATUS.SHADOW``
names in the first access clock, or zero while that bank is empty.

Slope window
~~~~~~~~~~~~

In the Small-cell build every bank of a chain holds the AM/AM slope table of
the set in that bank, which TRACK uses to scale its update. The address of
the slope ``P_i`` of node ``i`` in bank ``bank`` is

``0x2000 + chain*0x200 + bank*0x100 + i*4``

and the word holds ``P_i`` in bits 15 to 0 as unsigned Q3.13, with bits 31
to 16 zero. The bin fitter writes values between 0x0800 and 0x7FFF. A read
returns zero while the flag of the bank (``CH_STATUS.SLOPE_VALID0`` or
``SLOPE_VALID1``) is clear. A read while the bin fitter runs is refused with
``PSLVERR`` and returns zero. The bin fitter runs in the fit step of IDENTIFY
and TRACK (see the sequencer description for the phases shown meanwhile) and
for at most 60 clocks after an ABORT of that step.

A write goes only to the chain's shadow bank and follows the rules of the
shadow LUT window. It is refused with ``ERR_OWNED_STORE`` while a job owns
the bank, with ``ERR_REFUSED_WRITE`` while the shadow window is closed, and
with ``ERR_REFUSED_WRITE`` when it names the other bank or strobes fewer than
four bytes. Bits 15 to 0 of ``PWDATA`` are stored and bits 31 to 16 are
ignored. Writes are served while the bin fitter runs, because the tables of
each chain and bank sit in their own RAM and the fitter only uses the banks
of the job's chain, which APB cannot write at that time.

The flag of a bank changes as follows.

==================================================  ==========================================
Event                                               Flag
==================================================  ==========================================
reset                                               both banks clear
fit of IDENTIFY into the shadow bank                clear from its first slope write, set when
                                                    the job's fit completes
TRACK                                               the live bank's table is copied into the
                                                    shadow bank, whose flag is clear from the
                                                    first copied node and set when the fit
                                                    completes
commit or rollback                                  unchanged, so the table follows its set
APB write into the shadow bank                      set once all 64 nodes have been written
                                                    in the current APB load, clear before
``CH_CTRL.DISCARD``                                 shadow bank clear
datapath configuration write                        both banks clear
==================================================  ==========================================

An APB load of the slope table starts with the first slope write into the
shadow bank, or with the first LUT or theta write that makes the bank an APB
load (``BANKn_OWNER`` = 1), whichever comes first. It ends when a job takes
the bank, when a commit changes the shadow bank, or when the bank is
emptied. The first write of a new load clears the flag, so a set loaded over
APB without its own slope table cannot be tracked. Note that slope writes
alone do not make the bank an APB load for the bank manager, so IDENTIFY or
TRACK can still claim the bank and replace the table until a LUT or theta
write has been made.

A set loaded over APB with its slope table and committed by VERIFY can be
tracked. In the Small-cell build the sequencer takes the slope-valid flag of
the live bank where the Macro build checks the theta-valid flag, so a TRACK
whose live bank has no complete table ends with ``ERR_NO_COMMITTED`` in
PHASE_IDLE before anything is captured.

Capture window
~~~~~~~~~~~~~~

The capture window shows 4096 samples of one capture memory at a time.
``CAP_WINDOW_PAGE.MEM`` selects the memory and ``CAP_WINDOW_PAGE.PAGE``
supplies bit 12 of the sample index. Sample ``n`` of the selected memory,
with ``n`` from 0 to 8191, is at

``0x8000 + (n mod 4096)*8 + part*4``

with ``part`` 0 for I and 1 for Q, and ``PAGE`` equal to ``n >> 12``. A read
returns the component sign-extended to 32 bits from its width in that memory
(16 bits in REF, 18 in PLAY, 20 in OBS). Sample ``n`` is held in capture word
``n >> 3`` at position ``n mod 8``, and position ``s`` of a word of sample
width ``W`` occupies bits ``2W*s + 2W - 1`` to ``2W*s``, I in the upper
half.

Only REF can be written through the window, to load a reference ``yd`` for a
later job. A write replaces the addressed component with bits 15 to 0 of
``PWDATA``. Because the capture memory has no write mask, the register block
reads the word, replaces the component and writes the word back. Every
completed REF write is reported to the sequencer, which marks REF as loaded
through APB. REF is locked against window writes while a job runs and while it
holds a REF_CAPTURE load that no job has used yet.

Errors
------

A transfer answers ``PSLVERR`` with ``PREADY`` when its address is unmapped,
when it reads the slope window while the bin fitter runs, or when its write
is refused. A read answered with ``PSLVERR`` returns zero and is not logged.
A refused write changes nothing and is logged with the code below, the chain
named by the address (0 for global registers, the capture window and
unmapped addresses) and the phase of the running job (``PHASE_IDLE`` when no job runs). Note that a
refused ``JOB_CMD`` is therefore logged with chain 0, whatever chain it
names.

============================================================  ===================
Write                                                         Code
============================================================  ===================
unmapped address                                              ERR_REFUSED_WRITE
read-only register                                            ERR_REFUSED_WRITE
field value out of range (listed with each register)          ERR_REFUSED_WRITE
window write with ``PSTRB`` not 0xF                           ERR_REFUSED_WRITE
``JOB_CMD`` other than ABORT while a job runs                 ERR_BUSY
``CH_CTRL.DPD_EN`` set with no committed bank, not held       ERR_NO_COMMITTED
datapath configuration while not allowed                      ERR_REFUSED_WRITE
alignment while a job owns the chain                          ERR_OWNED_STORE
shadow LUT, theta or slope into a bank owned by a job         ERR_OWNED_STORE
shadow LUT, theta or slope while the shadow window is closed  ERR_REFUSED_WRITE
theta or slope into the bank that is not the shadow bank      ERR_REFUSED_WRITE
``CH_CTRL.DISCARD`` while a job owns the chain                ERR_OWNED_STORE
capture window into PLAY or OBS                               ERR_REFUSED_WRITE
capture window into REF while REF is locked                   ERR_OWNED_STORE
============================================================  ===================

When more than one rule applies, the first in the table decides the code.
``CH_CTRL.DISCARD`` follows the two shadow rows first. The shadow window is
closed while a trial is in progress, while an enable or disable is armed,
while the actuator has a change pending, and while it drains the pairs of
the previous selection after a flip.

Concurrent requests
-------------------

Requests can meet on one register, store or chain. The outcome of each case
is fixed as follows. Where a case is not listed, the two requests act on
separate state and their order is free.

============================================  ==============================================================
Case                                          Outcome
============================================  ==============================================================
register read during a job                    Served without wait states. It returns the value of the setup
                                              clock, and a read of ``LOG_DATA`` removes the entry it returns.
job command while a job runs                  Refused with ``ERR_BUSY``, except ABORT, which the sequencer
                                              takes and carries out at its next safe point. ABORT with no
                                              job running is accepted and has no effect.
job command and automatic job on one clock    The command runs and the automatic visit is skipped. An ABORT
                                              on that clock cancels the visit without an interrupt.
job parameter write during a job              Accepted, used from the next job.
``STROBE_TIMEOUT`` write during a job         Accepted and applied at once (see Swaps and automatic jobs).
``CAP_CTRL.ORX_SELECT`` write during a job    Accepted. ``o_orx_sel`` follows it once the job hands the ORx
                                              back.
DPD enable or disable while a job owns the    Accepted and held, ``CH_STATUS.HOLD`` set. A later write
chain, a trial is in progress or a change is  replaces the held value. It is applied after the job has ended
armed                                         and any rollback has been acknowledged, as the final
                                              selection. A held enable that finds no committed bank is
                                              dropped and logged with ``ERR_NO_COMMITTED``.
APB write into a shadow bank a job owns       Refused with ``ERR_OWNED_STORE``.
APB load in the shadow bank, then TRACK or    The job's claim of the shadow bank is refused, so the load is
IDENTIFY                                      kept. The job ends with ``ERR_OWNED_STORE``. VERIFY adopts
                                              the load, and ``CH_CTRL.DISCARD`` drops it.
claim and accepted APB shadow write on one    The write wins and the claim is refused.
clock
APB write while the shadow window is closed   Refused with ``ERR_REFUSED_WRITE``.
datapath configuration of a chain a job       Refused with ``ERR_REFUSED_WRITE``. The configuration of a
owns, or of a chain with DPD enabled          chain in bypass that no job owns is accepted during a job on
                                              another chain.
alignment write to the chain a job owns       Refused with ``ERR_OWNED_STORE``, so a write and a measurement
                                              never meet. Other chains accept it.
peak limit write in mid-traffic               Takes effect at the limiter input and the guard stage on the
                                              clock after the access. Pairs already past the limiter are
                                              clipped by the guard stage and counted in
                                              ``CH_GUARD_COUNT``.
REF write while REF is locked                 Refused with ``ERR_OWNED_STORE``.
capture window read during a job              Served with the wait states above. It returns the word as the
                                              memory holds it at the grant, which may be part way through
                                              an update by the job.
LUT window read during a job                  Served with two wait states. It returns the node as it was at
                                              the start of the first access clock, so a job write accepted
                                              in that clock or the clock before is not seen.
theta access and job theta access on one      The APB access is served first and the job access is granted
clock                                         on the next clock.
slope window read while the bin fitter runs   Refused with ``PSLVERR``, not logged.
W1C write and interrupt event on one clock    The bit stays set.
counter clear and event on one clock          The counter reads 1.
log read and new entries on one clock         The read removes the oldest entry, and the new entries are
                                              added behind it while room remains.
several log entries on one clock              Added in this order: register block, bank manager, sequencer.
============================================  ==============================================================

Register block ports
--------------------

The register block (``ozk_regs``) hands the configuration to the units and
takes their events. It decodes the APB4 access, decides its outcome, holds
the interrupt status, the job command and the error log, and serves the
windows (``ozk_regs_window``). The plain read-write global registers, their
field ranges and the settings taken from them sit in ``ozk_regs_global``,
and each chain's registers in one ``ozk_regs_chain``. Besides the APB4 port,
its connections to the other units are listed below. Per-chain ports are
arrays indexed by chain.

==================  =====  ==========================  ===============================================
Port                Dir    Type                        Description
==================  =====  ==========================  ===============================================
o_ilc_cfg           out    ilc_cfg_t                   ``ILC_*`` fields and ``TRACK_AMP_THRESHOLD``
o_cap_cfg           out    cap_cfg_t                   ``CAP_SETTLE`` to ``CAP_SLIP_COHERENCE``
o_solver_cfg        out    solver_cfg_t                ``SOLVER_*`` and ``TRACK_MU``
o_align             out    CHAINS x align_t            ``CH_ALIGN_*``
o_loop_jmax         out    CHAINS x loop_gain_t        ``CH_LOOP_GAIN.JMAX``, to the ILC engine
o_margin            out    16                          ``MARGIN``
o_strobe_timeout    out    32                          ``STROBE_TIMEOUT``, to every actuator
o_timer_interval    out    32                          ``TIMER_INTERVAL``
o_auto_track        out    1                           ``AUTO_CTRL.TRACK``
o_auto_monitor      out    1                           ``AUTO_CTRL.MONITOR``
o_auto_chains       out    CHAINS                      ``AUTO_CTRL.CHAINS``
o_nmse_alarm        out    fp32_t                      ``NMSE_ALARM``
o_peak_tolerance    out    16                          ``PEAK_TOLERANCE``
o_peak_limit        out    CHAINS x mag_t              ``CH_PEAK_LIMIT``
o_branch_cfg        out    CHAINS x BRANCHES           ``CH_BRANCH_CFG`` as ``branch_cfg_t``
o_coeff_map         out    CHAINS x 32                 ``CH_COEFF_MAP`` as ``coeff_map_t``
o_orx_sel           out    CHAIN_W                     steered chain, else ``CAP_CTRL.ORX_SELECT``
o_job_cmd           out    job_cmd_t                   accepted ``JOB_CMD``, valid for one clock
i_job_status        in     job_status_t                ``JOB_STATUS`` and ``JOB_CLOCKS`` fields
i_log               in     log_entry_t                 log entry from the sequencer, one clock
i_job_done          in     1                           sets ``IRQ_STATUS.JOB_DONE``
i_job_error         in     1                           sets ``IRQ_STATUS.JOB_ERROR``
i_nmse_alarm        in     1                           sets ``IRQ_STATUS.NMSE_ALARM``
i_nmse              in     nmse_update_t               writes ``CH_NMSE_*`` of one chain
i_align             in     align_update_t              writes ``CH_ALIGN_*`` of one chain
i_reject_count      in     [4][8]                      ``CAP_REJECTS``, rejected repetitions by reason
i_corr_sat_count    in     CORR_SAT_COUNT_W            ``CORR_SAT_COUNT``, from the correlator
i_extremes_valid    in     1                           writes ``CH_LOOP_GAIN`` of one chain
i_extremes_chain    in     CHAIN_W                     chain of the alignment estimate
i_jmin, i_jmax      in     loop_gain_t                 loop gain extremes, unsigned Q4.12
i_noise_energy      in     CHAINS x fp32_t             ``CH_NOISE_ENERGY``, from the sequencer
i_bank_peak         in     CHAINS x 2 x peak_power_t   ``CH_PEAK_BANK0`` and ``CH_PEAK_BANK1``
o_search_window     out    search_window_t             ``CAP_SEARCH_WINDOW``
o_align_fixed       out    1                           ``ILC_CTRL.ALIGN_FIXED``
i_orx_steer         in     orx_steer_t                 ORx steering by a running job
i_ref_locked        in     1                           REF is used by a job, REF writes refused
o_ref_written       out    1                           a REF word was written through the window
i_lut_sat           in     CHAINS                      one saturated LUT entry, counted
i_slope_busy        in     1                           the bin fitter runs, slope reads refused
i_slope_valid       in     CHAINS x 2                  slope table of each chain and bank valid
o_slope_rd          out    1                           slope table read, only while not busy
o_slope_wr          out    1                           slope table write into the shadow bank
o_slope_chain       out    CHAIN_W                     chain of the slope access
o_slope_bank        out    1                           bank of the slope access
o_slope_node        out    NODE_W                      node of the slope access
o_slope_wdata       out    BIN_SLOPE_W                 slope written
i_slope_rd_data     in     BIN_SLOPE_W                 slope, the clock after the read
o_cap_req           out    cap_req_t                   capture client ``CLIENT_APB``
i_cap_rsp           in     cap_rsp_t                   capture client response
==================  =====  ==========================  ===============================================

The actuator and bank manager connections (selection, drain, guard and
timeout events, LUT read port, shadow writes, theta port, enable, discard and
configuration requests, bank status and log entries) are described with
those units. The Macro build ties ``i_slope_busy``, ``i_slope_valid`` and
``i_slope_rd_data`` to zero.

Register header
---------------

``sw/ozk_dpd_regs.h`` is generated by ``scripts/gen_regs_header.py`` from the
register list in ``scripts/regmap.py``, which also holds the field
descriptions of the tables above. ``make test-regs_header`` compiles the
header into a testbench and compares its register and chain offsets, window
bases, the slope window macro, build constants, interrupt bit positions and
every code of the job, selection, bank state, owner, trial, capture memory,
phase and error enumerations with the package ``ozk_pkg``, 143 values in
all. Field positions and masks that only the register block defines (for
example those of ``JOB_CMD``) are not compared with the header.
