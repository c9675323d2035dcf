Verification
============

Every unit is checked against one transaction-level reference model, written
from the specification without reference to the RTL. Where the RTL and the
specification disagree, the specification decides.

Reference model
---------------

The model is the Python package ``ozk_model`` in ``dv/model``. It needs NumPy
and SciPy. The actuator part is bit-exact to the arithmetic of the interface
specification, and the adaptation part is floating point.

==============  ==============================================================
Module          Contents
==============  ==============================================================
constants.py    build constants, compared with ``ozk_pkg`` by the self-check
actuator.py     bit-exact actuator, double-precision actuator, selection logic
gmp.py          GMP basis, least squares, loaded Cholesky, LUT generation
adapt.py        ILC laws and loop, averaging, Farrow alignment, delay search
metrics.py      NMSE, in-band NMSE and ACLR
==============  ==============================================================

Bit-exact actuator
~~~~~~~~~~~~~~~~~~

``actuator.simulate`` takes a ``Stimulus``, which holds one row per clock of
everything an actuator sees at its ports: reset, traffic and playback pairs
with their valid and strobe bits, source select, arm and armed selection,
strobe timeout, peak limit, branch delays and lags, shadow writes and read
requests. It returns the model's view of every input clock, and
``actuator.finish`` applies the limiter and guard. The pair presented in
clock ``t`` leaves in clock ``t + ACT_LATENCY``.

The model is vectorized with NumPy ``int64`` over all samples of a run, so
100,000 pairs take a few seconds. Only the selection logic and the LUT
snapshots run clock by clock. It follows these rules.

* Inputs presented while ``i_rst_n`` is low are ignored. A reset clears the
  selection to bypass, the pending change and the tap history, and a pair
  leaves only if no reset was sampled while it was in flight.
* An arm in clock ``a`` is pending from clock ``a + 1``. The change is applied
  to the first pair after clock ``a`` that carries a frame strobe, or to the
  pair of clock ``a + T + 1`` for a strobe timeout ``T`` other than zero. In
  the second case the timeout counts even when that pair carries a strobe.
  A new arm replaces a pending one and restarts its timeout.
* A pair reads the bank content written before the clock it was presented.
  The model flags any shadow write into a bank that a pair in flight uses,
  because such a stimulus has no defined result.
* The limit is taken per pair at two clocks, at the limiter input and at the
  guard, so a test can move it in mid-traffic. The clocks are arguments of
  ``finish``, and the testbench passes the ones given in the actuator
  document (20 and 25).

The double-precision model uses the same LUT nodes with the exact ``|x|``, a
real-valued interpolation between the nodes, no rounding, a 16-bit clamp of
each component and a limiter that scales to exactly ``LIM/|y|``. It is the
reference for the requirement that the actuator output stays within -60 dB
NMSE of a double-precision model of the same LUTs.

Adaptation model
~~~~~~~~~~~~~~~~

The adaptation functions follow "Iterative Learning Control for RF Power
Amplifier Linearization" (sections III and IV) and the architecture. Where
the documents leave a choice open, the model takes the one in this table.

===================  ================================================================
Function             Rule
===================  ================================================================
ilc_init             ``u1 = yd / gavg``, not clipped
linear_update        ``u + gamma e``
gain_update          ``u + beta e u / y``, and ``u + gamma e`` where ``|y|`` is below
                     the amplitude threshold
run_ilc              ``|u|`` is clipped to the PA maximum input after every update.
                     Every update applies the step bound of the linear law,
                     ``step * jmax > init_gain << 13`` on the register words, where
                     ``jmax`` is given (0 leaves the bound out) or measured in
                     iteration 1 as ``init_gain`` times the largest ``|y| / |u|``.
                     From iteration 2 it also applies the error check, an error norm
                     above ``rho`` times the reference, which is twice E(1), then
                     E(2), then the smallest norm since. The first detection halves
                     gamma and beta (the step word by a right shift), makes E(k) the
                     reference and redoes the update from ``u_k``, applying both
                     checks again. A second detection aborts. ``rho`` defaults to
                     its reset value of 2.0.
                     With automatic step, gamma is 2 over the sum of the smallest and
                     largest ``|y| / |u|`` of the first measurement, which are the
                     loop gains ``Jmin / init_gain`` and ``Jmax / init_gain``, set
                     before its update.
gain_extremes        smallest and largest ``|y| / |u|`` where ``|yd|`` is at or above
                     the amplitude threshold
coherent_average     mean over the repetitions
ls_farrow            six taps at offsets -2 to 3, cubic in the fraction, fitted by
                     least squares over ``|f| <= 0.17``
DESIGN_FARROW        the observation unit's own Farrow coefficients and integer
                     weight evaluation, typed in from the observation document. The
                     identification scoring aligns captures with it.
search_delay         peak of ``|c|^2`` over the window and one guard lag each side,
                     parabolic fit, then the Farrow-shifted capture at
                     ``delta - 1/4``, ``delta`` and ``delta + 1/4`` over the whole
                     capture and a second fit. A peak on a guard lag is out of window.
complex_gain         ``g = sum y yd* / sum |yd|^2``, and ``c = 1/g``
basis                ``x(n - m_k) |x(n - m_k - g_k)|^(2p)`` for every enabled
                     ``coeff_map_t`` entry, circular over the capture
solve_cholesky       loading ``lambda trace / 32``, pivots on the diagonal of the
                     factor, condition estimate ``(max pivot / min pivot)^2``,
                     norm limit in the scaled basis, column scale removed at the end
lut_float64          ``LUT_k(r) = sum_p c_kp r^(2p)`` at ``r = i/64``, rounded to
                     nearest even, saturated to Q3.13 and counted
lut_fp32             the same by Horner's rule in FP32, with or without a fused
                     multiply-add
lut_generator        the LUT generator's own order: per branch from the highest power
                     down, further coefficients at one power added in index order,
                     every product and sum rounded to FP32 per component
nmse_db, aclr_db     NMSE and ACLR as defined in section V of the ILC paper, with the
                     channel bandwidth and spacing as arguments
===================  ================================================================

Self-checks
~~~~~~~~~~~

``make test-model_selfcheck`` runs the scripts in ``dv/model/tests``. The
bit-exact model is also compared with a second, clock-by-clock
implementation (``scalar_actuator.py``) that shares no code with it.

========================================  ====================================================
Check                                     Result
========================================  ====================================================
constants against ``ozk_pkg``             equal
CORDIC magnitude, 420,000 inputs          at most 1.29 LSB, within one unit of the 12th
                                          significant bit from 4096 up, 11.8 significant
                                          bits between 2048 and 4096
limiter, steady limit, 300,000 samples    no output above the limit, guard never fires,
                                          scale never above ``LIM/|y|``
vectorized against clock-by-clock model   identical on 3,000 clocks with resets, swaps,
                                          re-arms and a moving limit
bit-exact against double precision        -67.7 dB NMSE, 0.21% of pairs limited
linear ILC on a memoryless PA             converges without detection for ``gamma`` up to
                                          1.9/Jmax. With Jmax measured, 2.2, 2.5 and
                                          3/Jmax are halved by the step bound in
                                          iteration 1 and converge, and 5/Jmax is aborted
                                          there. Without Jmax the error check flags
                                          2.5/Jmax in iteration 5 and 3/Jmax in 3.
averaging gain on noise, L = 1 to 64      within 0.13 dB of ``10 log10(L)``
delay search over fractions 0 to 0.95     0.031 samples from the parabola alone, 0.0007
                                          after refinement, aligned in-band NMSE -67 dB
Farrow filter over 100 MHz                -73.1 dB, against -41.9 dB for cubic Lagrange
loaded Cholesky against ``lstsq``         8.5e-12 relative difference, limits trigger
tracking step on an identity plant        reaches the target set, damped by ``mu``
FP32 Horner against float64 LUT           within 1 LSB, and the generator order within 0 LSB
ILC, GMP fit, actuator, PA with memory    -24.6 dB without DPD, -63.6 dB with the fitted
                                          LUTs in the bit-exact actuator model
========================================  ====================================================

``make study-divergence`` runs the model's ILC over ORx SNR of 20 to 60 dB,
L = 1, 4, 16 and 64, N = 1,024 and 8,192 and two seeds, with 8 iterations
and the Jmax of the first capture in ``CH_LOOP_GAIN`` or none. It uses the
memoryless PA, the PA with memory and a linear PA, whose loop starts at the
ORx noise, and takes under a minute. Each entry below counts 80 runs.

===========  ==========  ==========================  ==========================
PA           Step        Jmax measured               No Jmax
===========  ==========  ==========================  ==========================
every PA     0.5 to 1.5  no detection                no detection
memoryless   1.9         no detection                no detection
memoryless   2.2         80 halved in iteration 1    64 halved in iterations
                                                     5 to 8
memoryless   2.5, 3.0    80 halved in iteration 1    72 and 76 halved
memoryless   5.0         80 aborted in iteration 1   67 aborted, 13 halved
with memory  1.9         no detection                no detection
with memory  2.2         80 halved in iteration 1    none flagged
with memory  2.5, 3.0    80 halved in iteration 1    35 and 74 halved
with memory  5.0         80 aborted in iteration 1   29 aborted, 51 halved
linear       1.9         55 halved                   55 halved
linear       2.2         80 halved in iteration 1    69 halved
linear       2.5, 3.0    80 halved in iteration 1    74 and 76 halved
linear       5.0         80 aborted in iteration 1   69 aborted, 11 halved
===========  ==========  ==========================  ==========================

Steps are multiples of 1/Jmax of the measured word. No step below the bound
ended in an abort, and every step above it was flagged once its Jmax was
measured. On the linear PA, whose loop starts at the ORx noise, a stable
step of 1.9/Jmax is halved once in 55 runs, as the ILC engine description
allows above a ``gamma * J`` of about 1.75.

The CORDIC result means that the specified arithmetic, which rounds the final
magnitude down, gives slightly less than 12 significant bits for magnitudes
between 2048 and 4096 (-24 to -18 dBFS). Its effect on the output is far
below the -60 dB target.

Actuator testbench
------------------

The actuator has its own testbench, ``ozk_tb_actuator`` in
``dv/tb/actuator``. It is a plain module that reads one stimulus line per
clock from a file, drives every port of ``ozk_actuator`` and writes every
output of the same clock to a second file. Python writes the stimulus from
the reference model's ``Stimulus`` and checks the outputs against the model.
One Verilator build is made for each branch count (12 and 1) and runs every
stimulus file, several at a time. Every run has a cycle watchdog. Runs start
with all registers at zero, except two runs of the reset test that start
from random register values, so that a fault seen only from a random state
does not hide the results of the other tests.

Stimulus line
~~~~~~~~~~~~~

A line holds 22 hexadecimal fields, separated by spaces. The outputs recorded
for a line are those of the clock before its inputs are driven.

=====  ===================  ======================================================
Field  Contents             Port
=====  ===================  ======================================================
1-3    reset, valid, slot   ``i_rst_n``, ``i_tx_valid``, ``i_tx_slot``
4      traffic pair         ``i_tx_pair`` (16 digits, ``pair_t``)
5-8    source, playback     ``i_src_play``, ``i_play`` valid, first and pair
9-10   arm, selection       ``i_arm``, ``i_arm_sel``
11     strobe timeout       ``i_strobe_timeout`` (8 digits)
12     peak limit           ``i_peak_limit`` (4 digits)
13-17  shadow write         ``i_lut_wr`` valid, bank, branch, node, data (I above Q)
18-21  read request         ``i_lut_rd_en``, bank, branch, node
22     branch taps          ``i_branch_cfg``, two digits a branch, last branch first
=====  ===================  ======================================================

Checks
~~~~~~

Every run checks these against the model.

* Each output pair equals the model bit for bit, and it is zero whenever
  ``o_dac_valid`` is low.
* The ``o_dac_valid`` pattern fits exactly one latency, and it must be
  ``ACT_LATENCY`` (28). Random valid gaps make the fit unique.
* No output sample exceeds the limit in force at the guard.
* ``o_ack``, ``o_timeout_hit``, ``o_armed``, ``o_live_sel``, ``o_drain`` and
  ``o_tap`` follow the model one clock later, ``o_guard_hit`` marks the
  clamped pairs 28 clocks after they were presented, and the read port
  returns the written node one clock after the request and holds it.
* In the swap tests every output pair is also compared with the model under
  each single selection, and a pair whose two lanes match two different
  selections is counted as mixed.
* The NMSE against the double-precision model is measured for every run with
  DPD selected.

Tests
~~~~~

=====================  ==================================================================
Test                   Stimulus
=====================  ==================================================================
actuator_bitexact      Gaussian traffic at -20, -14 and -9 dBFS, an NR carrier at
                       -12 dBFS, random LUT nodes, valid gaps, about 0.1% of samples
                       over the limit, loads and swaps between both banks and bypass
actuator_taps          every delay and lag with ``m + g <= 15`` on some branch, and
                       ``m + g = 15`` on all branches, with a distinct gain per branch
actuator_swap          arms at every pair phase from the strobe clock to two slots
                       before it, with slots every 1, 3 and 8 pairs and strobes on
                       invalid pairs. Timeout off, short and expiring next to a strobe,
                       re-arms while pending, and playback with repetition starts
actuator_limit         the limit lowered by large and 1-LSB steps, a random walk per
                       clock, 0, 1 and 65535, and changes in bypass
actuator_reset         resets of 1 to 40 clocks in traffic, while armed, while
                       draining and during a load, inputs valid during reset, a
                       valid pair in the first clock after every reset, and two runs
                       from random register values
actuator_lut_read      both banks read back during traffic, branches past the last,
                       and reads in the clock of a write to the same node
actuator_nmse          NR carriers at -10 and -16 dBFS and Gaussian traffic. It fails
                       above -60 dB NMSE against the double-precision model.
actuator_small         bit-exact, swap, limit and tap tests with one branch
actuator_bank          the actuator with the bank manager, described below
=====================  ==================================================================

Measured figures
~~~~~~~~~~~~~~~~

=======================================  =============  ================================
Figure                                   Target         Measured
=======================================  =============  ================================
forward latency, every mode              at most 32     28 in every run
NMSE against the double-precision model  -60 dB         -64.2 dB worst (NR at -10 dBFS)
output pairs mixing two selections       none           none over 1,656 flips
guard hits with a steady limit           none           none
=======================================  =============  ================================

Actuator with the bank manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second top, ``ozk_tb_actuator_bank``, connects one actuator to an
``ozk_bank_mgr`` with one chain, as in the block. The testbench plays the
register block and the job units. It passes an APB LUT write or discard only
while ``store_err`` is ``ERR_NONE``, a configuration write only while
``config_open`` is high, an enable only while ``enable_refused`` is low, and
a job write only while ``shadow_open`` is high, and it records which requests
were passed. It also records the arms and shadow writes that the actuator
took at each clock.

The run (``actuator_bank``) is a directed sequence with sparse, explicit slot
strobes, so every flip falls on a known clock. Its expectations are written
from the bank manager document next to the events: bank states, owners, trial
state, shadow index and window, held requests, the answer to each job
request, which requests are refused, each arm and its selection, and the log
entries. The actuator's outputs are checked bit for bit as in the other
tests, with the arms and writes it took from the manager.

=====================  ==================================================================
Part                   Stimulus
=====================  ==================================================================
reset and enable       both banks empty, enable refused before and after an APB load
trial and commit       an APB load adopted by a job, a commit refused before the flip,
                       a trial flipped at a strobe and committed
shadow window          writes, a discard and a configuration write refused while a
                       disable is armed, a write refused while draining and passed
                       after it
configuration write    both banks emptied, an enable refused after it
rollback               a job load, trial, rollback with ``ERR_NOT_BETTER``, a write
                       refused while rolling, a second trial committed
enable and disable     a disable and an enable applied at strobes, a repeated enable
                       that arms nothing, a disable held while a job runs
abort and timeout      a trial withdrawn before its flip, an enable applied by the
                       strobe timeout
=====================  ==================================================================

Top-level testbench
-------------------

The top-level testbench ``ozk_tb_top`` in ``dv/tb/top`` drives every port of
``ozk_dpd_macro`` (``ozk_dpd_small`` when compiled with ``OZK_TB_SMALL``). It
is the one harness of every top-level test, the identification tests
included, and it is built once per shipped build (``build/top_tb/macro`` and
``build/top_tb/small``). The test is chosen at run time with ``+TEST=name``
and the name printed in its verdict with ``+NAME``. Every run applies an
8-clock reset first and has a cycle watchdog (``+MAX_CYCLES``). A run prints
one ``PASS`` or ``FAIL`` line with its figures, or a ``DONE`` line for a test
that is scored afterwards, and the make target passes only on a ``PASS``
line. Stimulus seeds are fixed.

==================  ===========================================================
Component           Job
==================  ===========================================================
APB master          APB4 reads and writes with ``PSTRB``. Each access is
                    checked against the expected ``PSLVERR`` and fails after
                    64 wait states. Wait states and the completion clock of
                    every access are recorded.
CFR driver          One per chain. Drives a pair on every clock from a pair
                    file, from random samples or from a directed queue, valid
                    with a programmed probability, with a slot strobe on every
                    N-th valid pair. Invalid pairs carry random data and
                    strobes, which the block must ignore.
DAC sink            One per chain. Records every output pair with its clock
                    and checks that ``o_dac_pair`` is zero while
                    ``o_dac_valid`` is low.
plant               The PA of every chain and the ORx, described below.
limiter reference   The limiter and guard arithmetic of the interface
                    specification, in ``ozk_tb_limiter_pkg``.
==================  ===========================================================

A pair driven on a rising edge is present in the clock that the edge starts,
and the sink files an output under the clock in which it is present, so the
latency is the difference of the two clock numbers. The APB master changes
its outputs on the falling edge. Two nonblocking drives of ``PSEL`` on one
rising edge, the end of one transfer and the start of the next, were not
resolved in program order by the simulator, and the falling edge avoids
them. A transfer requested on a rising edge still presents its setup phase
in the clock that edge starts.

The reset monitor checks ``o_dac_valid`` and ``o_pready`` in every clock in
which ``i_rst_n`` is low, the first one included, because the interface
specification states both for as long as the input is low. Only the first
clock of the power-on reset is left out.

Adding a test
~~~~~~~~~~~~~

A test is a task ``test_<name>`` in a file of its own. A test that needs only
the harness goes in ``dv/tb/top/ozk_tb_test_<name>.svh``, and an
identification test, which uses the tasks of
``dv/tb/identify/ozk_tb_identify_tasks.svh`` (``reg_write``, ``bring_up``,
``start_job``, ``wait_job`` and the others), goes in
``dv/tb/identify/ozk_tb_test_<name>.svh``. The task reports each error
through ``fail`` and ends the run with ``finish(figures)``, or with
``finish(figures, 1'b1)`` when a script scores the run afterwards.

The test is registered by two adjacent lines in ``dv/tb/top/ozk_tb_tests.svh``,
the include of its file and its dispatch entry:

.. code-block:: systemverilog

   `include "ozk_tb_test_<name>.svh"
   `OZK_TB_TEST("<name>", test_<name>())

Entries are kept in name order, so that two branches that each add a test
merge cleanly. A test that needs the Macro build is placed in the section
that is compiled out of the Small-cell build. Each entry becomes an initial
block that waits for the end of the reset and runs its task if ``+TEST``
matches. A name that matches no entry, or more than one, fails the run.

A harness compiled with ``+define+OZK_TB_ONLY="<name>"`` elaborates the
initial block of that one entry, so the task bodies of the other tests are
never compiled. The test runs with the same task, checks and ``PASS`` line as
on the full harness. Its random data, strobes and addresses can differ from
those of the full harness, because Verilator seeds every process that uses
process control from the shared random stream when it starts, and the full
harness starts more of them. Most of the C++ of the full harness is test bodies, and
the register test on a harness of its own (``make test-top_regs_only``,
``build/top_tb/only_regs``) builds in about a third of the time. It is the
mutant target of the register block, and ``test-top_regs`` stays in ``make
test`` on the full harness.

The make rule is one line in a file of ``dv/mk``. For an identification test
it is ``$(eval $(call identify_rule,<name>,<cycle limit>))`` in
``dv/mk/top_identify.mk``, which registers ``test-identify_<name>`` with
``make test`` and passes it on its ``PASS identify_<name>`` line. A test
scored by a script of its own, or a test of the harness alone, gets a rule
like those of ``top_bypass`` and ``top_plant`` that adds its name to
``TESTS``. Every rule depends on ``$(TOP_TB_MACRO)`` or ``$(TOP_TB_SMALL)``
and gives the run its cycle limit with ``+MAX_CYCLES``.

Tests
~~~~~

=================  ===========================================================
Test               Stimulus and checks
=================  ===========================================================
top_bypass         An NR carrier of 100 MHz on chains 0 and 2 (two of 100 MHz
                   side by side on chain 2), full-scale random samples on
                   chains 1 and 3, 20% valid gaps on chains 2 and 3, limit at
                   65535. The latency is fitted per chain from the whole
                   record and must be ``ACT_LATENCY`` in every chain. Every
                   output pair must then equal its input exactly.
top_peak_limit     Samples spread evenly in magnitude up to the corner of full
                   scale, the four corners and samples at each limit and
                   within 2 LSB of it, 10% valid gaps. Limits are lowered,
                   raised, and written twice back to back in mid-traffic. Every
                   output is compared with the limiter reference. The ports
                   do not show where the limiter input and the guard sit, so
                   near a change every placement with the guard after the
                   limiter input is tried, and one must reproduce every output.
                   ``CH_GUARD_COUNT`` must equal the pairs that placement
                   clamps. Independently of the placement, no sample may
                   exceed the largest limit in force in its last 29 clocks,
                   and an over-limit sample at a steady limit must keep at
                   least 98% of it.
top_reset          Two resets in full traffic (12 clocks and 1 clock), with a
                   write held on the bus through the longer one. ``PREADY``
                   and every ``o_dac_valid`` must stay low, the held write must
                   not land, every readable register must hold its reset
                   value, and no pair may leave within ``ACT_LATENCY`` clocks
                   of the release. An APB access and a CFR pair start in the
                   first clock after each reset. The first pair must leave
                   exactly ``ACT_LATENCY`` clocks later, and every pair after
                   it must be exact.
top_reset_random   ``top_reset`` after a power-on reset of one clock, on seeds
                   1 to 6. The Small-cell build holds its power-on reset for 1
                   to 6 clocks on seeds 1 to 6 and for one clock on seed 7. An
                   ``ID`` read must complete in the first clock out of the
                   power-on reset, and 2,000 idle clocks follow it before the
                   resets in traffic.
top_regs           Every register word of the build, taken from the field tables of
                   the register description (below), read at its reset value
                   without wait states. Each word is written eight times with
                   random data, with each single byte strobe, all, none and two
                   random strobes. A write the field ranges refuse must answer
                   ``PSLVERR`` and leave the word as it was, every other write
                   must change exactly the strobed read-write bits, and the whole
                   word is read back, so reserved, write-only, W1C and counter
                   bits must read as the table gives them. Read-only words must
                   refuse every write. Every refusal must be logged with its code,
                   the chain of the address and PHASE_IDLE. ``JOB_CMD`` must start
                   nothing without byte 0, refuse an unlisted code and an absent
                   chain, and take an ABORT without a job without effect. The
                   theta, LUT and capture windows of every chain are written and
                   read back, with 0 wait states on theta and LUT writes, 2 on
                   their reads, at most 14 on a capture read and 25 on a REF
                   write, and partial strobes, the non-shadow bank and PLAY and
                   OBS must be refused. Every unmapped word of the register space
                   and two words of each window gap are read (``PSLVERR``, zero,
                   not logged), a quarter of them written, and the log is made to
                   overflow and cleared by W1C writes.
top_regs_table     The field table of the register tests must equal what
                   ``ozk_tb_regs_table.py`` makes of the register description
                   now, so the tests cannot fall behind the document.
top_irq            Each interrupt source in turn on the last chain: job done
                   (REF_CAPTURE), job error (MONITOR refused without alignment),
                   NMSE alarm (MONITOR with ``NMSE_ALARM`` at zero) and log
                   overflow. The source is raised with its enable clear and every
                   other enable set, and ``o_irq`` must stay low. It is then
                   enabled, disabled, cleared with byte 0 unstrobed and with the
                   other bits (``o_irq`` must follow the enable and the bit must
                   stay), cleared, and raised again while enabled. A MONITOR under
                   an ``NMSE_ALARM`` of 1e30 must raise no alarm.
top_errors         Requests meeting a REF_CAPTURE and a VERIFY held in PHASE_REF
                   by a stopped chain input, until ``CAP_WATCHDOG`` ends them
                   with ERR_CAP_WATCHDOG. Commands, the owned chain's alignment,
                   datapath configuration, DISCARD, REF, and LUT and theta writes
                   into the adopted bank must be refused with the codes of the
                   register description, in the job's phase, while parameters,
                   the other chain and an unclaimed shadow load are accepted.
                   Then a REF_CAPTURE load locking REF, an IDENTIFY refused over
                   an APB load that is kept, VERIFY committing a unity set with a
                   zero margin, configuration refused with DPD enabled, and a
                   disable armed with the slot strobes stopped. The shadow window
                   must be closed while it is armed, enables and disables must be
                   held, and the change must come after ``STROBE_TIMEOUT`` and
                   count once in ``CH_TIMEOUT_COUNT``. Refused starts (no load,
                   no REF, TRACK of an APB set, no alignment) end the run. Every
                   job end is checked for ``o_irq``, ``IRQ_STATUS``,
                   ``JOB_STATUS.RESULT`` and its log entry, and the chain must
                   pass its traffic exactly through its live set afterwards.
top_meet           Requests that meet an event on one clock, swept clock by clock
                   across it. A W1C write of ``JOB_DONE`` is placed from 6 clocks
                   before to 3 clocks after the first clock of ``o_irq`` of a
                   REF_CAPTURE, and each time the interrupt must either have been
                   seen or still be pending. A ``LOG_DATA`` read is placed from 8
                   clocks before to 2 after the interrupt of a MONITOR refused
                   without alignment, behind three older entries, and all four
                   entries must come out once and in order. ``JOB_CLOCKS`` must
                   hold the job length, at most 3 clocks short of the interrupt,
                   and a MONITOR must steer ``o_orx_sel`` to its chain and hand it
                   back to ``ORX_SELECT``. Back-to-back transfers with no idle
                   clock then check that ``JOB_STATUS.BUSY`` reads 1 in the
                   three reads right behind an accepted REF_CAPTURE command and
                   0 behind a refused code and an ABORT at idle. ``PSTRB`` = 0
                   writes to ``CH_BRANCH_CFG`` and ``CH_COEFF_MAP`` must be
                   refused and logged while a job owns the chain, and on an open
                   chain they must be accepted without changing either register
                   or emptying a loaded bank, which a one-byte write of the same
                   value then empties.
top_job_result     An APB load of a unity set on chain 0 with ``CAP_REJECT_LIMIT``
                   at 0, N = 1,024 and L = 16. VERIFY runs with every ORx pair
                   flagged overrange, and again on a new load with ``MARGIN``
                   at 0xFFFF. ``JOB_STATUS`` is read back to back from the
                   transfer behind the ``JOB_CMD`` write until 64 reads after
                   ``BUSY`` falls. Every read with ``BUSY`` set must show
                   ``RESULT`` at 0, PHASE_RESTORE must be seen, and every read
                   after it must show ``ERR_CAP_REJECTS`` (one overrange
                   rejection, logged in PHASE_BASELINE) or ``ERR_NOT_BETTER``
                   (logged in PHASE_DECIDE, bypass live).
top_plant          Traffic in bypass into the plant, with a thermal step and a
                   drift, ORx steering through ``CAP_CTRL``, a one-sample
                   slip, blanking and a valid gap. The plant log is replayed
                   by the Python mirror, described below, and a log without
                   its end line fails.
=================  ===========================================================

Every top-level and identification run starts with every flop and memory
at a random value (``+verilator+rand+reset+2``) drawn from a fixed seed,
which is 1 for the top-level tests and 5 for the identification tests. The
sequencer, solver and bin fitter unit runs also start from random state on
their own fixed seeds. ``+APB_TRACE`` prints every APB transfer. The
Small-cell build runs ``top_bypass``, ``top_peak_limit``, ``top_regs``,
``top_reset``, ``top_reset_random``, ``top_errors``, ``top_irq``,
``top_job_result`` and ``top_meet`` as ``top_small_bypass``,
``top_small_peak_limit``, ``top_small_regs``, ``top_small_reset``,
``top_small_reset_random``, ``top_small_errors``, ``top_small_irq``,
``top_small_job_result`` and ``top_small_meet``, which are part of ``make
test``. The identification tests are compiled out of it.

The register tests take their field table from the register description.
``dv/tb/top/ozk_tb_regs_table.py`` reads the field tables of the global and
chain registers and writes ``dv/tb/top/ozk_tb_regs_table.svh``, which is
committed and rewritten by ``make regs-table``. The words of the
``CH_BRANCH_CFG`` and ``CH_COEFF_MAP`` arrays are laid out as in the register
header, because the field tables give only their first word. The field ranges
that refuse a write are typed into ``write_outcome`` from the register notes.

Error outcomes
~~~~~~~~~~~~~~

Each row of the error table of the architecture is raised at the top level by
the tests below. A job error is checked for its result code, ``JOB_ERROR``
without ``JOB_DONE``, one log entry with the code, chain and phase, and the
live set and traffic of the chain afterwards.

.. list-table::
   :header-rows: 1
   :widths: 25 22 53

   * - Error
     - Test
     - What is checked
   * - Repetition rejected
     - ``identify_overrange``, ``identify_slip``, ``identify_slip_half48``,
       ``identify_slip_half50``, ``identify_blanking``, ``identify_job_errors``,
       ``small_gap``
     - OBS equals the sum of the accepted repetitions only, and
       ``CAP_REJECTS`` counts each reason exactly (overrange, slip, blanking,
       and valid gaps in ``identify_job_errors`` and ``small_gap``).
   * - Delay peak on a guard lag
     - ``identify_align_sweep``, ``small_out_of_window``
     - ``ERR_OUT_OF_WINDOW`` logged in PHASE_ALIGN, ``JOB_ERROR``, no update
       pass, ``KNOWN`` cleared, bypass still live (``identify_align_sweep``)
       or the committed set kept (``small_out_of_window``).
   * - Rejections over the limit, capture watchdog
     - ``identify_blanking``, ``identify_slip``, ``identify_job_errors``,
       ``live_slip``, ``top_errors``, ``identify_slip_fail``, ``small_gap``
     - ``ERR_CAP_REJECTS`` in PHASE_CAPTURE, PHASE_BASELINE or PHASE_VERIFY
       with the live selection, banks, owners, theta and one period of
       traffic kept. ``ERR_CAP_WATCHDOG`` in PHASE_REF of REF_CAPTURE and
       VERIFY, ``JOB_CLOCKS`` at least ``CAP_WATCHDOG`` and at most 65,536
       clocks more, traffic exact through the live set. ``ERR_CAP_WATCHDOG``
       in PHASE_CAPTURE of MONITOR during a live shot, no NMSE written, and
       the next MONITOR normal.
   * - Divergence
     - ``identify_diverge``
     - One rerun of the update pass at 3/Jmax, ``ERR_DIVERGED`` at 5/Jmax with
       ``JOB_ERROR``, a log entry and the live set and theta kept. The logged
       phase is not checked.
   * - Strobe timeout while a change is armed
     - ``top_errors``, ``identify_abort_phases``
     - A disable armed with the slot strobes stopped is applied no earlier
       than ``STROBE_TIMEOUT`` after the write, ``CH_TIMEOUT_COUNT`` reads 1
       (0 on the other chains) and 0 after a write, no interrupt, and an
       enable at a strobe counts nothing. ABORT of a TRACK trial with the
       strobes stopped ends within its bound.
   * - Non-positive pivot, condition or norm over the limit
     - ``identify_narrowband``, ``identify_job_errors``, ``identify_pivot``,
       ``small_pivot``
     - ``ERR_CONDITION`` (or ``ERR_PIVOT``) on a tone, ``ERR_NORM`` under a
       norm limit of 1e-10 and ``ERR_PIVOT`` on zero traffic with no loading,
       each logged in PHASE_SOLVE, live set kept. On the Small-cell build a
       TRACK that fills no node ends with ``ERR_PIVOT`` in PHASE_FIT and keeps
       the live set.
   * - LUT value saturation
     - ``identify_job_errors``
     - ``CH_LUT_SAT_COUNT`` nonzero after a build of values near 8, the set
       verified and, with a zero margin, committed, the chain back in
       traffic, the counter cleared by a write. The documents give no log
       entry or interrupt for it, so these are printed only.
   * - Candidate not better by the margin
     - ``identify_rollback``
     - ``ERR_NOT_BETTER`` logged in PHASE_DECIDE, ``JOB_ERROR``, bank 0 live
       and committed, theta and one period of traffic unchanged.
   * - Candidate verified at a peak below the floor
     - ``identify_low_drive``, ``small_low_drive``
     - A set identified at 0.3 of full scale is not committed. In
       ``small_low_drive`` it ends with ``ERR_LOW_DRIVE`` logged in
       PHASE_DECIDE, ``JOB_ERROR``, the live set, slope table and kept peak
       unchanged, and the same job commits once ``PEAK_TOLERANCE`` is 0.
   * - Command while busy, refused configuration write
     - ``top_errors``, ``top_regs``, ``identify_abort``
     - ``ERR_BUSY`` logged in the phase of the running job, an unlisted code
       refused with ``ERR_REFUSED_WRITE`` first, datapath configuration
       refused while a job owns the chain and with DPD enabled, field ranges
       refused at idle, each with ``PSLVERR`` and the register unchanged.
   * - DPD enable with no committed bank
     - ``top_regs``
     - ``ERR_NO_COMMITTED`` with ``PSLVERR`` on every chain, ``CH_STATUS``
       still zero.
   * - APB write into an owned store or an unused load
     - ``top_errors``, ``identify_abort``
     - Alignment, DISCARD and REF refused with ``ERR_OWNED_STORE`` while a
       job runs, REF after a REF_CAPTURE until a job uses it, LUT and theta
       writes into a bank adopted by VERIFY, IDENTIFY refused over an APB
       load with the load kept, TRACK over an APB load in ``identify_abort``.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

The cases of the concurrent-request table of the register description are
covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - Job command while a job runs, ABORT without a job
     - ``top_errors``, ``identify_abort``, ``top_regs``
   * - Job command and automatic job on one clock
     - Not tested, because the clock of a timer visit cannot be placed from
       the ports.
   * - Job parameter write during a job
     - ``top_errors`` (accepted, its use by the next job is not checked)
   * - DPD enable or disable held
     - ``identify_enable_hold`` (during a job), ``top_errors`` (while a change
       is armed, replaced by a later write). A held enable without a committed
       bank is only printed, because the error table of the register
       description refuses it instead.
   * - APB write into a shadow bank a job owns, APB load then a claim
     - ``top_errors``, ``identify_abort``
   * - APB write while the shadow window is closed
     - ``top_errors``
   * - Datapath configuration during a job or with DPD enabled
     - ``top_errors``
   * - Peak limit write in mid-traffic
     - ``top_peak_limit``
   * - REF write while REF is locked
     - ``top_errors``
   * - APB and job theta access on one clock
     - Not tested, because the job's theta clocks cannot be placed from the
       ports.
   * - W1C write and interrupt event on one clock
     - ``top_meet``
   * - Counter clear and event on one clock
     - Not tested.
   * - Log read and new entries on one clock
     - ``top_meet``
   * - Several log entries on one clock
     - Not tested.

Results
~~~~~~~

=======================  ======================================================
Test                     Measured
=======================  ======================================================
top_bypass               latency 28 clocks in all four chains, 21,620 valid
                         pairs equal to their input
top_peak_limit           22,055 pairs at a steady limit and 177 next to a
                         change equal to the limiter reference, 23,080 limited
                         samples at least 98% of the limit, guard counts 10, 5,
                         0 and 7 as predicted
top_regs                 192 words at their reset values without wait
                         states, 1,058 writes accepted and 470 refused and
                         logged, 944 unmapped addresses read and 236 written,
                         theta and LUT reads 2 wait states, capture reads at
                         most 6, REF writes at most 9, log overflow and its
                         interrupt
top_regs_table           109 fields, equal to the register description
top_irq                  all four sources on chain 3
top_errors               every outcome as specified, the disable applied
                         3,006 clocks after its write with ``STROBE_TIMEOUT``
                         at 3,000
top_meet                 21 trials, no interrupt or log entry lost, ``o_irq``
                         525 clocks after a REF_CAPTURE command (``JOB_CLOCKS``
                         524) and 10 after a refused MONITOR, BUSY set right
                         behind the command, ``PSTRB`` = 0 writes as specified
top_plant                PA outputs equal to 1.4e-15 of their RMS, all 11,008
                         ORx codes equal, interpolator -68.8 dB against an
                         ideal delay, noise 0.08 dB from the programmed SNR, 35
                         samples over range
top_reset                2 resets in traffic, 384 register reads at reset
                         values, 4,936 pairs exact after the resets, first
                         access in the first clock out of reset, no reset clock
                         with ``o_dac_valid`` or ``PREADY`` high
top_reset_random         as ``top_reset`` in each of the six runs, and the
                         first read complete in the first clock out of the
                         power-on reset
top_small_bypass         latency 28 clocks in both chains, 12,000 valid pairs
                         equal to their input
top_small_peak_limit     11,024 pairs at a steady limit and 116 next to a
                         change equal to the limiter reference, 10,823 limited
                         samples at least 98% of the limit, guard counts 8 and
                         4 as predicted
top_small_regs           92 words at their reset values, 445 writes accepted
                         and 283 refused, 1,128 unmapped addresses read and
                         282 written, wait states as in ``top_regs``
top_small_irq            all four sources on chain 1
top_small_errors         as ``top_errors``
top_small_meet           as ``top_meet``
top_small_reset          2 resets in traffic, 184 register reads at reset
                         values, 1,268 pairs exact after the resets, first access
                         in the first clock out of reset, no reset clock with
                         ``o_dac_valid`` or ``PREADY`` high
top_small_reset_random   as ``top_small_reset`` in each of the seven runs, and
                         the first read complete in the first clock out of the
                         power-on reset
=======================  ======================================================

All runs have the RTL assertions enabled.

Plant models
------------

The plant (``ozk_tb_plant`` in ``dv/tb/plant``, classes in
``ozk_plant_pkg``) puts a PA behind every DAC output and one observation
receiver behind the PAs, steered by ``o_orx_sel``. It is written in real
arithmetic. The Python module ``ozk_model.plant`` mirrors it with the same
equations and parameters, and ``ozk_model.waveform`` writes the NR test
signals. Samples are in full-scale units, so a DAC code is divided by 32768
and an ADC code of ``W`` bits is the value times ``2^(W-1)``.

The plant counts clocks ``P`` from its last restart. The DAC pair sampled in
clock ``P`` holds samples ``2P`` and ``2P + 1``, and the ORx pair it drives
for clock ``P`` holds samples ``2P + 2`` and ``2P + 3`` in the same count.
The ORx delay ``D`` is therefore measured in samples from the DAC port to
the ORx port. A command given in clock ``P`` acts from the samples of clock
``P + 1`` on.

PA
~~

Each chain has its own PA, a Wiener-Hammerstein model with a slow thermal
gain and phase at its output.

#. Input filter ``v(n) = sum_k a_k x(n - k)``, four complex taps.
#. Rapp AM/AM ``A(r) = G r / (1 + (G r / A_sat)^(2p))^(1/(2p))`` and Saleh
   AM/PM ``phi(r) = alpha r^2 / (1 + beta r^2)`` on ``r = |v|``, so
   ``w = A(r) v / r exp(j phi(r))``.
#. Output filter ``z(n) = sum_k b_k w(n - k)``, four complex taps.
#. ``y = 10^(g/20) exp(j theta) z``. Per sample, ``g`` moves to its target
   as ``g = (1 - 1/tau) g + g_target/tau``, and ``theta`` likewise.

=========================  ===================================
Parameter                  Default
=========================  ===================================
``G``                      1.0
``A_sat``                  0.8
``p``                      2
``alpha``, ``beta``        0.8 rad, 2.0
``a_0`` to ``a_3``         1, 0.12 - 0.05j, 0.02 + 0.03j, 0
``b_0`` to ``b_3``         1, -0.06 + 0.04j, 0, 0
``g``, ``theta``           0 dB, 0 degrees
=========================  ===================================

A test can replace the first three steps by the memory polynomial
``z(n) = x(n) (1 + a_1 |x(n)|^2 + a_2 |x(n)|^4) + x(n - 1) (b_0 + b_1 |x(n - 1)|^2)``
(``set_polynomial``), which the Python mirror follows as well.

``step`` sets ``g`` and ``theta`` at once, and ``drift`` sets new targets
with a time constant ``tau`` in samples. The PA output of every chain is
kept for the current clock (``pa_re``, ``pa_im``), so a closed-loop test can
score it against the desired signal at the plant's own delay.

Observation receiver
~~~~~~~~~~~~~~~~~~~~

#. ``s(n) = sum_k h(k) y_c(n - D - k)`` for ``k`` from -11 to 12, where
   ``c`` is the chain on ``o_orx_sel``. ``h(k)`` is ``sinc(k - mu)`` times a
   Blackman-Harris window of half width 12, scaled to a sum of one. Its
   error against an ideal delay is below -100 dB up to 0.17 of the sample
   rate, and ``D`` must be at least 13.
#. ``t = g_orx exp(j theta_orx) s``, multiplied by the blanking gain (0)
   while blanking is on.
#. ``t + sigma (n_I + j n_Q)`` with ``sigma = rms / sqrt(2 10^(SNR/10))``,
   where ``rms`` is the signal RMS at which the SNR is defined. The
   Gaussian pair of sample ``n`` comes from ``n`` and the seed alone
   (splitmix64 and Box-Muller), so Python draws the same noise.
#. ``floor(t 2^(W-1) + 0.5)`` per component, saturated to ``W`` bits, with
   the lane's overrange flag set when either component saturates. ``W`` is
   14 in the Macro build and 10 in the Small-cell build.

``slip`` moves ``D`` by a number of samples, ``blank`` switches blanking,
and ``gap`` drops ``i_orx_valid`` for a range of clocks. While
``i_orx_valid`` is low the pair and the flags carry random data.

Python mirror
~~~~~~~~~~~~~

The plant writes every parameter, every command and, per clock, the DAC
samples, the PA outputs, the ORx codes and flags and ``o_orx_sel`` to a log.
``plant.py`` replays the log and checks that the PA outputs agree to 1e-9
of their RMS, that the ADC codes agree with at most 0.1% off by one LSB
(double rounding can differ between the two), that the interpolator is
within -60 dB of an ideal band-limited delay on the NR signal, and that the
noise in the logged codes is within 0.3 dB of the programmed SNR.

NR waveforms
~~~~~~~~~~~~

``waveform.py`` fills every resource element of a py3gpp resource grid with
random 256QAM symbols and modulates it at 614.4 Msps. Carriers are given as
bandwidth, subcarrier spacing and offset, so two 100 MHz carriers at -50 and
+50 MHz give 200 MHz of occupied bandwidth. The sum is scaled to the
programmed RMS, clipped in magnitude and rescaled until the crest factor
settles at the programmed value (8 dB), and quantized to Q1.15 pairs with
lane 1 in the upper half of each 64-bit word. The test signals are written
into the build folder at test time.

Identification tests
--------------------

The identification tests drive the Macro top ``ozk_dpd_macro`` from its
ports and registers only, on the Macro build of the top-level testbench.
Their tasks and tests are in ``dv/tb/identify``. They add a per-clock trace
of the chain under test (chain input, DAC output, PA output and ORx port)
and dumps of the capture, LUT and theta windows, and they can force the
overrange flag on single ORx pairs. Tests that need the reference model end with a
``DONE`` line, and ``score_identify.py`` reads the dumps and prints the
verdict. A run that printed ``FAIL`` or no ``DONE`` line is never scored as
a pass.

Setup
~~~~~

One chain (chain 0) carries traffic and the others are idle. The traffic is
a 100 MHz NR carrier at -14 dBFS RMS with an 8 dB crest factor, band-limited
in the FFT so that it repeats exactly every N samples, played at one valid
pair per clock with a slot strobe every 64 pairs. REF captured at any point
of the traffic is therefore a rotation of one period. The signals and the
gains of the PA below are made by ``dv/tests/cases/identify_cases.py`` and
kept in ``dv/tests/cases`` (``make identify-cases`` rewrites them).

=========================  ==================================================
Setting                    Value
=========================  ==================================================
PA                         plant default with memory, or its static part only
                           with a gain of 1.6 (divergence test)
ORx delay and fraction     40 samples (41 for odd D), 0.3 sample
ORx gain and phase         0.9, 30 degrees
ORx SNR                    40 dB, 60 dB in the divergence test
CAP_SETTLE                 256 clocks
ILC_INIT_GAIN              1/1.0727, the PA's small-signal gain
ILC_STEP (beta)            0.75 (``ILC_RHO`` at its reset value)
SOLVER_LOADING             1e-5
SOLVER_NORM_LIMIT          64 (default) in the tests of the fit and the clock
                           count, 1024 in the others
branches k = 0 to 11       delay ``k mod 4``, lag ``k div 4``
coefficients 0 to 11       branch ``j div 3`` at power ``j mod 3``
coefficients 12 to 27      branch ``4 + (j-12) div 2`` at power 1 or 2
coefficients 28 to 31      disabled
=========================  ==================================================

The loading is ten times the default because the pivot-ratio estimate of
this basis without column scaling is 3e6 at 1e-6, above the default limit of
1e6, and 5e5 at 1e-5. In the model the larger loading costs less than 1 dB
of closed-loop NMSE (-60 dB instead of -61 dB).

The alignment registers are written from the plant with ``KNOWN`` set. The
playback index is taken at the actuator input stage, one clock after the
chain port, so the integer delay is ``D = 2 (ACT_LATENCY - 1) + 40 = 94``.
The averaged-capture test confirms it, because the model's delay search on
the captured OBS finds 94.39 (the 0.3 sample of the ORx plus the group delay
of the PA filters). The gain is ``c = 1/(0.9 e^(j30))``, so the learning target is a PA
output equal to yd. The step gamma (``CH_ALIGN_STEP``) is given as a
multiple of Jmax, the largest ``|y|/|u|`` over samples at or above the
amplitude threshold in iteration 1, which the case generator computes on
the Python mirror of the plant (1.318 with memory, N = 2,048). The
memoryless PA of the divergence test has Jmax = 1.6, its gain, so that
5/Jmax fits the Q3.13 step register.
Step and initial gain are written as unsigned Q3.13 as the register map
gives them.

Tests
~~~~~

======================  ========================================================================
Test                    Stimulus and checks
======================  ========================================================================
identify_linear         IDENTIFY with the linear law, N = 2,048, L = 8, K = 6, gamma = 1/Jmax,
                        40 dB ORx SNR. It must commit bank 0. The candidate NMSE registers
                        must agree within 0.1 dB with the model's NMSE of the verification
                        capture, read through the capture window and aligned with the
                        programmed D, fraction and c. The live NMSE registers must agree within
                        0.5 dB with the NMSE at the PA output while the baseline plays yd. The
                        closed-loop NMSE of the PA output in traffic against the chain input at
                        the plant's true delay (the forward latency) must be -40 dB or better,
                        and the best lag must be zero. ACLR at +-100 MHz is printed.
identify_gain           The same with the instantaneous-gain law (beta = 0.75).
identify_bitexact       IDENTIFY with N = 2,048, L = 8, K = 6. The shadow LUTs are read through
                        the LUT window during the verification capture and must equal the
                        model's LUT generator applied to the committed theta. Traffic after
                        the commit must equal the bit-exact actuator model with those LUTs on
                        every pair, and its NMSE against the double-precision model must be
                        -60 dB or better.
identify_selection      The first IDENTIFY after reset, as above. Every DAC pair is classed as
                        bypass of yd, candidate output of yd (bit-exact model, cyclic history)
                        or neither. No pair mixes the two in its lanes, traffic before the job
                        is bypass, the baseline is bypass, the candidate starts at yd pair 0 (a
                        repetition start) and no bypass pair follows it. At most 8 pairs of
                        neither kind are allowed at the return to traffic, where the tap line
                        still holds playback samples.
identify_rollback       IDENTIFY to a commit (L = 2, K = 6), then IDENTIFY with MARGIN = 0xFFFF.
                        The second job must end with ERR_NOT_BETTER and JOB_ERROR, log
                        ERR_NOT_BETTER in
                        PHASE_DECIDE, leave bank 0 live and committed with its theta unchanged,
                        and leave one period of traffic output bit for bit as before.
identify_diverge        Memoryless PA of gain 1.6, 60 dB SNR, N = 2,048, L = 4, K = 5, MARGIN of
                        0 dB, three jobs with gamma = 1.5, 3 and 5 over Jmax. A rerun of the
                        update pass shows as a PHASE_UPDATE lasting more than 3N/4 + 100 clocks
                        in one iteration. The reruns and the iteration of the first must equal
                        those of the model's ``run_ilc`` on the same PA (``diverge.txt``: none at
                        1.5/Jmax, one in iteration 3 at 3/Jmax, one in iteration 2 at 5/Jmax).
                        A job whose step after its halvings lies below 2/Jmax must end without
                        ERR_DIVERGED and with a candidate NMSE below -35 dB. The job the model
                        aborts (5/Jmax) must end with ERR_DIVERGED logged and the live set and
                        its theta unchanged, and the others must log no ERR_DIVERGED.
                        Before each job the test reads ``CH_LOOP_GAIN``, ``ILC_INIT_GAIN`` and
                        ``CH_ALIGN_STEP``. A step over the step bound must instead be rerun in
                        iteration 1 and aborted there when its half is over the bound too. With
                        ``ALIGN_FIXED`` after reset the Jmax field is zero, so the model rows
                        apply.
identify_diverge_floor  The PA with memory at 40 dB ORx SNR, N = 1,024 of the N = 2,048 signal,
                        L = 16, K = 8, the linear law, ``ALIGN_FIXED`` and ``CH_ALIGN_STEP`` =
                        0x2000 (gamma = 1.0, below 2/Jmax). ``ILC_RHO``, the other ``ILC_*``
                        settings, the ``CAP_*`` and ``SOLVER_*`` settings, ``MARGIN``,
                        ``PEAK_TOLERANCE``, ``CH_PEAK_LIMIT`` and ``CH_LOOP_GAIN`` are read and
                        must hold the
                        reset values of the register description, and are not written. Three IDENTIFY jobs in a row must each end with
                        ERR_NONE or ERR_NOT_BETTER after PHASE_VERIFY, with no ERR_DIVERGED
                        logged and no update pass rerun (a halving), counted as in
                        ``identify_diverge``. ``identify_diverge_floor8192`` runs the same with
                        N = 8,192, and ``small_diverge_floor`` and ``small_diverge_floor8192``
                        run both on the Small-cell build.
identify_abort          A reference IDENTIFY (N = 2,048, L = 1, K = 4, MARGIN of 0 dB) records
                        the phases it passes through. ABORT is then written in each of them in turn. Each
                        job must end with ERR_ABORTED and JOB_ERROR, with bank 0 live and
                        committed, its theta unchanged and the traffic output as before. Then
                        a MONITOR written during a capture must answer PSLVERR and log
                        ERR_BUSY while the job completes. Back-to-back capture window reads
                        during an IDENTIFY must see at most 14 wait states and leave the job
                        within 10% of the reference clock count. A timer MONITOR on chain 1
                        between REF_CAPTURE and IDENTIFY with USE_REF must leave chain 0's REF.
                        An APB load of a unity LUT must survive a timer TRACK (skipped) and a
                        commanded TRACK (ERR_OWNED_STORE), and VERIFY must then score the load
                        within 2 dB of the bypass NMSE. An ABORT in PHASE_DECIDE or later may
                        meet a job that has already finished, so there only the end state
                        (trial idle, no job owning the chain) is checked.
identify_average        Two IDENTIFY jobs with N = 2,048, L = 4, K = 1, aborted in PHASE_TRIAL so
                        that OBS keeps the baseline capture, with D even (94) and odd (95). In
                        the second, overrange is forced on the ORx pair predicted to be the last
                        of repetition 1. The committed OBS bank must equal, sample by sample,
                        the sum of the first L clean repetitions of the logged ORx stream at the
                        16-clock gap cadence, and the overrange must have hit the last pair of
                        a rejected repetition. The live NMSE registers must agree within 0.1 dB
                        with the model's NMSE of the same capture at the programmed D.
identify_clocks         IDENTIFY with N = 8,192, K = 8, L = 16 and the alignment left unknown
                        (ORx delay 43, fraction 0.37, gain 0.83 at -47 degrees, the default
                        search window). It must commit, and both the testbench's count from
                        the JOB_CMD access to the interrupt and JOB_CLOCKS must be at most
                        800,000. ``CH_ALIGN_*`` must then read ``KNOWN``, a delay within 0.005
                        samples of the loop delay and a c within 0.2 % of 1/g. The loop delay
                        is ``2 (ACT_LATENCY - 1)`` plus the ORx delay and fraction plus the
                        plant's true delay tau, and g is the plant's gain, both defined
                        below the table.
identify_align_sweep    Linear memoryless PA, N = 2,048, K = 1, L = 1, window of lags 86 to
                        101. Twenty IDENTIFY jobs with the ORx fraction at 0, 0.05, ..., 0.95,
                        each aborted in its update pass, must each leave ``KNOWN`` set and a
                        delay within 0.005 samples of the plant's. With the window at lags 90
                        to 105 and fraction 0, a loop delay of 90 or 105 must be found, and 89
                        or 106 must end the job with ``ERR_OUT_OF_WINDOW`` and JOB_ERROR, log it
                        in PHASE_ALIGN, run no update pass, clear ``KNOWN`` and leave bypass
                        live.
identify_align_carrier  Flat carrier of 48 tones of amplitude 0.035 on the DFT bins nearest an
                        even spread from -50 to +50 MHz (``align_tones_100``), memoryless PA
                        compressing and then linear, ORx gain 0.9 at 30 degrees and 40 dB SNR
                        against the RMS of the carrier, N = 2,048, K = 1, L = 1. For each PA,
                        24 fractions spread over [0, 1) by the golden ratio, each with ORx
                        noise seeds 77, 78 and 79, at loop delays from 70 to 169, with a
                        64-lag window whose first lag is 31 below the loop delay. Every
                        IDENTIFY, aborted in its update pass, must leave ``KNOWN`` set and a
                        delay within 0.005 samples of the plant's. The plant's delay is found
                        by ``score_align.py`` from the Python mirror of the plant, as the peak
                        of the correlation of the ORx input (PA at the initial drive, then
                        the ORx fraction filter) with yd.
identify_noise_gain     ORx blanked to noise alone (about 104 LSB RMS per component), N = 8,192,
                        alignment programmed, every capture check at its reset value. For L =
                        1, 2, ..., 64 an IDENTIFY is aborted after its first capture and both
                        OBS banks are read through the capture window. The bank that the
                        capture unit reads next holds the L repetitions (the other holds
                        L - 1, or its power-up contents after the first job), and its power
                        divided by L squared must be 10 log10(L) within 0.5 dB below the
                        power of the L = 1 capture.
identify_auto_step      N = 2,048, L = 4, alignment unknown, ``AUTO_STEP`` set, K = 1. Two
                        jobs with ``CH_ALIGN_STEP`` at 0 and at 3/Jmax are aborted at the
                        first phase shown after the update pass, before the baseline capture
                        writes OBS. The model conditions the committed OBS bank at the
                        estimated delay and fraction with the integer Farrow of the
                        observation unit and takes Jmin and Jmax by their definition
                        (``pass_gain_extremes``). ``CH_LOOP_GAIN`` must hold each within half
                        a Q4.12 LSB plus 4.5 * 2^-16 relative for the choice of the extreme
                        sample and 2^-20 relative for the FP32 steps, and ``CH_ALIGN_STEP``
                        must equal the model's 2 g/(Jmin + Jmax), with g the init gain read
                        from ``ILC_INIT_GAIN``, within the quantization of Jmin and Jmax and
                        of the step (Q3.13). A third job at 3/Jmax runs to
                        its end. With K = 1 it runs no error check, so it must end with
                        ERR_DIVERGED exactly when half the automatic step in ``CH_ALIGN_STEP``
                        is over the step bound of ``CH_LOOP_GAIN``.
identify_align_loop40   As ``identify_clocks`` with N = 2,048, L = 8, K = 6, gamma = 1/Jmax. It
                        must commit, and the closed-loop NMSE in traffic at the plant's true
                        delay must be -40 dB or better, with the best integer lag at zero.
                        ACLR, the NMSE at zero fraction and the fractional lag measured on the
                        PA output are printed for information.
identify_align_loop20   The same at 20 dB ORx SNR with L = 64. Its closed-loop NMSE at the
                        plant's true delay must be at most 3 dB above that of a 40 dB run made
                        by the same target.
identify_peak_full      As ``identify_align_loop40`` with ``AUTO_STEP``, the traffic file
                        rescaled so that its largest magnitude is 32767 and the PA saturation
                        raised to 2.0 so that the peaks can pass. The correlator's saturation
                        count must read zero and the closed loop at the plant's true delay
                        must reach -40 dB.
identify_peak_backoff   The same with the largest magnitude 20 dB below full scale.
identify_step_bound     The memoryless PA of ``identify_diverge`` with gamma = 1.9/Jmax and
                        2.5/Jmax. Neither may log ``ERR_DIVERGED``. The number of update reruns
                        and the iteration of the first must equal those of the model's
                        ``run_ilc`` on the same PA (none at 1.9/Jmax, one in iteration 4 at
                        2.5/Jmax), or follow the step bound as in ``identify_diverge``.
identify_overrange      IDENTIFY with N = 2,048, L = 4, K = 1, aborted in PHASE_TRIAL. Overrange
                        is forced on lane 0 of pair 515 of repetition 1 and on lane 1 of the
                        last pair of repetition 2 of the baseline capture. The committed OBS
                        bank must equal, sample by sample, the sum of repetitions 0, 3, 4 and 5
                        of the logged ORx stream, each forced pair must land where planned,
                        CAP_REJECTS must count two overrange rejections and no other, and the
                        live NMSE registers must agree within 0.1 dB with the model's NMSE of
                        the capture.
identify_blanking       A reference IDENTIFY commits bank 0 (L = 1, K = 2). With
                        CAP_REJECT_LIMIT = 3 and L = 2 the ORx is then blanked from the first
                        PHASE_CAPTURE, and in a second job the PA output drops by 40 dB from
                        PHASE_BASELINE. Each job must end with ERR_CAP_REJECTS, JOB_ERROR and
                        one log entry in the phase of the failed capture, with CAP_REJECTS
                        counting four blanking rejections and no other, and leave the live
                        selection, the bank states and owners, the theta of bank 0 and one
                        period of traffic output as they were. The blanked job must end between
                        3 (N/2 + 16) + N/2 and 4 (N/2 + 16) + N/2 + 768 clocks after the
                        blanking, which brackets the decision of the fourth rejected repetition.
identify_slip           The capture of identify_overrange with the ORx one sample late for
                        repetition 1 only, the step and its return placed in the gaps. OBS must
                        be the sum of repetitions 0, 2, 3 and 4, and CAP_REJECTS must count one
                        slip and no other rejection. After a reference commit, with
                        CAP_REJECT_LIMIT = 3 and L = 1, the ORx delay steps by one sample when
                        PHASE_TRIAL is seen, and in a second job when the first update pass
                        starts. The jobs must end with ERR_CAP_REJECTS logged in PHASE_VERIFY
                        and in PHASE_CAPTURE of the next iteration, with four slip rejections
                        in CAP_REJECTS, the live set kept as in identify_blanking and the
                        candidate not committed.
identify_narrowband     After a reference commit the chain carries a 9.6 MHz tone of amplitude
                        0.25 (``corner_cases.py``), for which every basis column is a multiple
                        of x. With SOLVER_LOADING and SOLVER_COND_LIMIT at their reset values
                        the model's pivot-ratio estimate is 7.5e6, so IDENTIFY must end with
                        ERR_CONDITION (or ERR_PIVOT) logged in PHASE_SOLVE and keep the live
                        set. CAP_SLIP_COHERENCE is 0xFFFF, because lags 0 and 1 of a tone
                        correlate equally and the slip check would decide on noise.
identify_job_errors     After a reference commit (L = 1, K = 2), with K = 1 and CAP_REJECT_LIMIT
                        = 3, ORx valid drops on 1% of the clocks from PHASE_BASELINE on, and
                        the job must end with ERR_CAP_REJECTS in PHASE_BASELINE and four gap
                        rejections. With SOLVER_NORM_LIMIT at 1e-10 the next must end with
                        ERR_NORM in PHASE_SOLVE. Both must keep the live set as in
                        identify_blanking. Then ILC_INIT_GAIN of 0xFFFF, a zero step and a
                        zero margin make u* the clipped 8 yd, so the LUT values saturate.
                        CH_LUT_SAT_COUNT must be nonzero and the set verified and committed.
identify_pivot          After a reference commit (L = 1, K = 2), the traffic is scaled to zero
                        with every pair still valid, SOLVER_LOADING and CAP_BLANK_THRESHOLD are
                        written to 0 and IDENTIFY runs with K = 1. Every enabled column of the
                        basis is then zero and the loading adds nothing, so the first pivot is
                        zero and the job must end with ERR_PIVOT in PHASE_SOLVE and keep the
                        live set as in identify_blanking. With the loading of the other tests
                        kept, a run on a copy of the testbench ended with ERR_LOW_DRIVE and
                        failed.
identify_swap_strobe    After a reference commit, CH_CTRL.DPD_EN is cleared and set 34 times,
                        each write completing between 8 clocks before and 8 clocks after a slot
                        strobe at the chain port. Every DAC pair is classed as bypass or bank
                        from its lanes of at least 1,024 in abs(I) + abs(Q). No pair may mix the
                        two, every flip must start at a strobe pair, and one arm latency must
                        explain every flip.
identify_slip_half48,   IDENTIFY with its own alignment estimate (16 lags), N = 2,048, L = 4,
identify_slip_half50    K = 1, at a loop fraction of 0.48 or 0.50, with the ORx one sample late
                        for repetition 1 of the baseline. OBS must be the sum of repetitions 0,
                        2, 3 and 4 and CAP_REJECTS must count one slip, so no good repetition is
                        rejected and the slipped one is not accepted.
identify_slip_tone,     Chain 1 carries five tones (``corner_cases.py``) into the static PA,
small_slip_tone         with no ORx noise, N = 1,024, lags 52 to 99 and CAP_REJECT_LIMIT = 3. At
                        a loop delay of 72.494, and again at 72.52, IDENTIFY estimates the
                        alignment, whose fraction must lie within 0.1 of one half. The first
                        IDENTIFY of the Macro build (L = 4, K = 1) has the ORx one sample late
                        for repetition 1 of the baseline, at 60 dB ORx SNR so that the sum fits
                        the logged stream at one alignment only, and is scored as in
                        identify_slip. The others (L = 1) are aborted in their update pass. A
                        clean MONITOR then locates its live shot from REF, and the next MONITOR
                        runs with the ORx one sample late until the last ORx pair of that shot
                        has arrived. That shot must be the only slip counted, the MONITOR must
                        end with ERR_NONE and its REF must come from the retake. The same
                        follows with the ORx one sample early. No clean MONITOR may reject a
                        shot.
identify_realign,       The NR carrier of 1,024 samples, linear static PA, loop delay 80 + f with
small_realign           f = 0.5, 0.3, 0.7 and 0.9 in turn, ORx at 60 dB SNR, N = 1,024, L = 8,
                        K = 1, lags 60 to 123, two complete IDENTIFY jobs at each fraction. Each must end with ERR_NONE or
                        ERR_NOT_BETTER, no capture may reject a repetition, and ``CH_ALIGN_*``
                        must read ``KNOWN`` and a delay within 0.005 samples of the loop delay.
identify_ref_chain,     Random traffic of its own on every chain, N = 1,024. REF_CAPTURE on chains
small_ref_chain         2, 3, 1, 0, 2 and 0 in turn (1, 0, 1, 0 and 1 on the Small-cell build),
                        then MONITOR on chains 3 and 1 (0 and 1), so that each capture follows
                        one of another chain. Every pair is valid in the first two captures, the
                        last REF_CAPTURE of the Macro build and the MONITORs, and 60 % of the
                        pairs of every chain in the others. The last two REF_CAPTUREs set
                        SLOT_START, with a strobe every 7 valid pairs.
                        REF must equal N/2 consecutive pairs of the named chain as driven, an
                        invalid pair as zero, from a valid pair after the command (with its
                        strobe under SLOT_START).
identify_slip_comb,     Six tones of 0.072, 0.045, 0.075, 0.072, 0.123 and 0.113 of full scale
small_slip_comb         spread over 0.125 of the sample rate (``slip_comb_cases.py``) on chain 1,
                        the memory polynomial PA with a_1 = -0.10 + 0.04j, a_2 = 0.015 - 0.008j,
                        b_0 = 0.06 - 0.02j and b_1 = -0.015 + 0.006j, ORx gain 0.9 at 30 degrees
                        without noise, loop delay 73 programmed as known with the exact gain,
                        N = 1,024, K = 1, L = 1, ALIGN_FIXED, every CAP_* register at reset. For
                        three phase sets of the tones (a, b and c), REF is written through the
                        capture window and an IDENTIFY with USE_REF is aborted in its update
                        pass. Its capture must reject nothing. ``score_slip_comb.py`` then
                        checks that REF reads back as written and that the OBS bank that
                        correlates with REF at lag 73 (coherence of at least 0.9) has its
                        largest lag power at lag 0 over the whole repetition. A whole IDENTIFY
                        on set a must then reject nothing in any capture, pass PHASE_UPDATE,
                        PHASE_BASELINE and PHASE_VERIFY, and either commit or end with
                        ERR_NOT_BETTER logged in PHASE_DECIDE. The Macro build sets the
                        condition and norm limits out of reach, as in identify_slip_tone. In
                        the model of these captures lag 0 leads by 4.7 to 6.5 % over the whole
                        repetition, and the whole-word sums of the slip rule keep every neighbour
                        at or below 0.957 of it at every start word, while sums over positions 1
                        to 6 of each word would put a neighbour above it by 0.4 to 2.3 %
                        (``make slip-comb-cases``). The scorer also requires the slip rule,
                        applied to the captured observation, to keep lag 0 highest at every start
                        word.
identify_slip_fail,     Random traffic of amplitude 12,000 on every chain, chain 0 at loop delay
small_slip_fail         70 with the alignment programmed, ORx at 40 dB SNR, N = 1,024. MONITOR
                        jobs on chain 0 end on the watchdog or are aborted during their live
                        shot, each followed by a MONITOR with CAP_WATCHDOG at reset, so that a
                        failure or ABORT meets a REF read of the slip check between grant and
                        data. The first MONITOR after each of 24 resets runs with CAP_WATCHDOG
                        from 280 to 303. With the ORx left on chain 0, CAP_WATCHDOG is then set
                        32 to 43, 64 to 75 and 280 to 291 clocks above the distance from the
                        command to the first tap pair of the shot, and an ABORT is written 48
                        to 59 and 360 to 371 clocks after that pair. With ``CAP_CTRL.ORX_SELECT`` on chain 1, so that
                        every MONITOR settles the receiver first, CAP_WATCHDOG steps by one
                        clock over the 544 clocks from the first tap pair of the shot, and the
                        ABORT sweep is repeated. A stopped job must end with ERR_CAP_WATCHDOG
                        (or ERR_ABORTED), JOB_ERROR and one log entry in PHASE_CAPTURE, with no
                        rejection, no NMSE written and no alarm, JOB_CLOCKS from
                        CAP_WATCHDOG to CAP_WATCHDOG + 258 plus the distance of the shot from
                        the command, and the interrupt within 256 clocks of an ABORT. Each
                        following MONITOR must end with JOB_DONE, no log entry, no rejection and
                        an NMSE within 1 dB of the first normal one, which must agree within
                        0.2 dB with the NMSE of REF and OBS read through the capture window.
identify_verify_limits  After a reference commit and with MARGIN = 0xFFFF, a unity set is loaded
                        through the LUT window and VERIFY must end with ERR_NOT_BETTER logged in
                        PHASE_DECIDE. A second load is verified and aborted in PHASE_BASELINE,
                        which must end with ERR_ABORTED logged in that phase. After a discard,
                        IDENTIFY at N = 4,096 with SOLVER_COND_LIMIT = 1.0 must end with
                        ERR_CONDITION in PHASE_SOLVE, because the pivot-ratio estimate is 1.0
                        only when every pivot is equal. Each job must leave bank 0 live.
identify_abort_phases   IDENTIFY with the alignment estimate, TRACK, REF_CAPTURE and MONITOR
                        are each run once to record their phases, and then aborted in each of
                        them (N = 2,048, L = 1, K = 2, MARGIN = 0xFFFF so that no candidate
                        wins, STROBE_TIMEOUT = 20,000). The clocks from the edge that completes
                        the ABORT write to the first edge with o_irq high must stay within
                        ``256 + W`` of the interface specification, for the phase of the
                        ERR_ABORTED log entry. Each job must end with ERR_ABORTED, JOB_ERROR and
                        one log entry (or, from PHASE_DECIDE on, with its own result), and keep
                        the live set as in identify_blanking. Two TRACK jobs are aborted with
                        the slot strobes stopped, one in PHASE_TRIAL before its flip and one in
                        PHASE_VERIFY after it, and CH_TIMEOUT_COUNT must not move.
identify_abort_armed    A reference IDENTIFY (N = 2,048, L = 1, K = 2) commits bank 0. Its LUTs
                        are taken as the model's LUT generator applied to the committed theta,
                        the generator that identify_bitexact checks against the LUT window. With
                        MARGIN = 0xFFFF and STROBE_TIMEOUT = 0, a TRACK and an IDENTIFY are each
                        aborted as soon as CH_STATUS shows their trial armed, with the slot
                        strobes stopped from PHASE_SOLVE. The interrupt must follow the ABORT
                        write within 256 clocks, with ERR_ABORTED, JOB_ERROR and one ERR_ABORTED
                        entry in PHASE_TRIAL, and CH_TIMEOUT_COUNT must not move. The candidate
                        bank must be loaded and unowned, and the live selection, the live bank,
                        the owners and the live theta must be as before the jobs. The candidate
                        LUTs are read through the LUT window after each job. Every DAC pair of
                        traffic after the ABORT (for the TRACK) or from 8 pairs after the
                        interrupt (for the IDENTIFY) to 2,048 clocks of traffic after the job
                        must equal the bit-exact actuator model on the live LUTs, and the
                        candidate LUTs must give another output on some of those pairs. For the
                        IDENTIFY, which plays yd until it ends, no DAC pair from the CH_STATUS
                        read that saw the trial armed to 8 pairs after the interrupt may equal
                        the model's output of the candidate on the cyclic yd where it differs
                        from the live set's. This shows that the trial was withdrawn rather than
                        applied and flipped back. Scored by score_identify.py.
live_slip               An IDENTIFY commits a set (N = 2,048, L = 4, K = 4, 40 dB ORx SNR) and
                        CAP_REJECT_LIMIT is set to 3. A MONITOR and, after a PA step of 0.1 dB
                        and 1 degree, a TRACK then run without a slip. CAP_REJECTS is read
                        between the status polls and must stay zero in every live capture,
                        MONITOR must end with ERR_NONE and TRACK with ERR_NONE or
                        ERR_NOT_BETTER. The ORx is then one sample late from the first status
                        poll that shows PHASE_CAPTURE of a MONITOR, PHASE_CAPTURE of a TRACK and
                        PHASE_TRIAL of a TRACK. Each job must end with ERR_CAP_REJECTS,
                        JOB_ERROR and one log entry in PHASE_CAPTURE, PHASE_CAPTURE and
                        PHASE_VERIFY, count four slip rejections and no other in CAP_REJECTS,
                        and keep the live set as in identify_blanking, the last with its
                        candidate not committed. The MONITOR must leave the live NMSE registers
                        unchanged and raise no NMSE alarm.
monitor_delay           IDENTIFY as in identify_linear but at 60 dB ORx SNR, then MONITOR with
                        the ORx delay and the programmed D set even (94) and odd (95). Each
                        MONITOR must end with ERR_NONE. The live NMSE registers must agree
                        within 0.1 dB with the model's NMSE of the same live shot, read through
                        the capture window (the OBS bank the shot changed), with D already
                        applied, the programmed fraction, c cut to a signed 14-bit mantissa
                        and samples 0, 1 and the last three left out. They must also be within
                        3 dB of the closed-loop NMSE at the PA output. The model's NMSE of the
                        same shot with D applied a second time is printed.
monitor_spread          IDENTIFY as in identify_linear (40 dB ORx SNR), then traffic from the
                        8,192-sample carrier and eight MONITOR jobs at different offsets. Each
                        must end with ERR_NONE. The spread of the live NMSE registers (largest
                        minus smallest) is printed beside ``MARGIN``.
reset_phases            A reference IDENTIFY (N = 2,048, L = 1, K = 2) and a reference TRACK
                        record the phases they pass through. For each of them in turn the job is
                        started again (a TRACK after a fresh IDENTIFY) and ``i_rst_n`` is held
                        low for 4 clocks as soon as ``JOB_STATUS.PHASE`` shows the phase. A
                        short phase missed by the status reads is tried up to three times.
                        ``PREADY`` and every ``o_dac_valid`` must stay low and every
                        ``o_dac_pair`` zero in reset, an APB read of ``ID`` and a CFR pair
                        must start in the first clock after it, and the pairs must then pass
                        exactly in bypass. Every chain must then be in
                        bypass with both banks empty and no trial, every alignment unknown,
                        the sequencer idle, the log empty and no interrupt pending, and an
                        IDENTIFY with ``USE_REF`` must be refused with ERR_NO_REF. A complete
                        IDENTIFY must commit after the last reset.
track_drift             IDENTIFY as in identify_linear but at 60 dB ORx SNR, then a PA drift of
                        -0.2 dB and 1 degree (time constant 16,384 samples, 100,000 clocks to
                        settle) that must degrade the closed loop by at least 6 dB. Commanded
                        TRACK jobs with ``TRACK_MU`` = 1.0 must bring it back within 3 dB of the
                        figure before the drift in at most 4 rounds. A second drift of the same
                        size must then be tracked the same way by timer TRACK jobs
                        (``AUTO_CTRL.TRACK``, ``TIMER_INTERVAL`` 40,000). Every round must end
                        with ERR_NONE or ERR_NOT_BETTER, leave the chain idle with the expected
                        bank live, find the best closed-loop lag at zero, and no job may start
                        inside the 4,096-clock closed-loop window.
track_drift_gain2       track_drift with a PA gain of 2 (gamma = 1/Jmax scaled with it), where
                        the loop gain is near 2 and a tracking pass that wrote e instead of
                        gamma times e would not shrink the error.
track_drift_snr40       track_drift at 40 dB ORx SNR, the observation SNR of the closed-loop
                        target, with the same identification, drift, rounds and limits.
identify_modes          Selection and source changes with every DAC pair scored against the
                        bit-exact actuator model, described under "Mode changes" below.
track_timeout           IDENTIFY to a commit (L = 1, K = 2), then TRACK with ``MARGIN`` =
                        0xFFFF and ``STROBE_TIMEOUT`` = 20,000, with the slot strobes stopped
                        once PHASE_SOLVE is seen. The five flips of the pooled segments and the
                        rollback can then only be applied by the timeout. The job must end with
                        ERR_NOT_BETTER within (6 + 2) timeouts and 100,000 clocks, with JOB_ERROR
                        and one ERR_NOT_BETTER entry in PHASE_DECIDE, ``CH_TIMEOUT_COUNT`` must
                        move by 6, and the live selection, bank states, owners, theta and one
                        traffic period must be as before.
======================  ========================================================================

The same sweep also runs outside make test, scored the same way but with no
limit, because the delay-estimate figure covers neither case.
``make measure-identify_align_narrow`` runs it on ``align_tones_40`` (48 tones
from -20.5 to +20.5 MHz, 0.020 of the sample rate RMS) with 12 fractions and
two seeds. ``make measure-small_align_carrier`` runs ``identify_align_carrier``
unchanged on the Small-cell build.

Plant's true delay
~~~~~~~~~~~~~~~~~~

A test that estimates its own alignment sees the PA only through the ORx, so
the loop delay it measures contains the group delay of the PA as well as the
ORx delay. The ILC then drives the PA output towards ``g yd(n - tau)``, where
tau is the plant's true delay and g its gain, and the closed loop of these
tests is scored against that signal. This is the NMSE of "Iterative Learning
Control for RF Power Amplifier Linearization" (sections V-B and VI), which
compares the PA output with yd once the two are synchronized.

tau and g are computed from the Python mirror of the plant, never from the
run. One period of the traffic at the drive of the test (rescaled and
rounded as the testbench does it in the peak tests) is multiplied by
``ILC_INIT_GAIN`` and played twice through the noiseless PA with the
saturation of the test. tau is the delay at which the second period best
correlates with yd, the band-limited correlation being evaluated exactly by
DFT, and g is that correlation divided by the energy of yd
(``align_truth.py`` in ``dv/tests/cases``).

The closed-loop NMSE is taken between the PA output divided by g and the
chain input delayed by tau, at the forward latency. The delay is applied by
DFT over one period, which is exact because the traffic repeats every N
samples, and the scoring fails if the chain input in its window does not
repeat. The NMSE at zero fraction and the best integer lag are computed as
well, and the lag must be zero. In the tests that write the alignment
registers from the ORx alone, the registers leave the group delay of the PA
out of the loop. Their true delay is therefore the forward latency itself,
and their target is yd.

Results
~~~~~~~

The table gives the results of ``make test`` on the Macro build with the
register formats of the register map (step and init gain Q3.13).
The closed-loop NMSE is measured at the PA output in traffic after the
commit, against the desired signal at the plant's true delay. The delay
rows hold each test to 0.005 samples, tighter than the delay-estimate
figure of the observation description (Fractional refinement), because
every test plays a signal that repeats in N.

==========================================  ==============  =========================================
Figure                                      Target          Measured
==========================================  ==============  =========================================
identification clocks, N = 8,192, K = 8,    800,000         736,118 (JOB_CLOCKS 736,117), committed,
L = 16, alignment estimated                                 alignment estimated
(``make test-identify_clocks``)
estimated delay against the plant in the    0.005 samples   +0.0001, c 0.006 % (limit 0.2 %)
same run
estimated delay, fraction 0 to 0.95,         0.005 samples   0.0020 at 0.90, 0 of 20 over
N = 2,048 (``identify_align_sweep``)
estimated delay on a flat 100 MHz tone       0.005 samples   +0.00175, 0 of 144 over, 0.0007 rms
carrier, 144 estimates
(``identify_align_carrier``)
delay 90 and 105 in a window of 90 to 105,   found,          both found,
89 and 106 outside                           refused         89 and 106 refused with
                                                             ERR_OUT_OF_WINDOW and KNOWN cleared
averaging gain on noise alone, L = 2 to 64   0.5 dB          -0.057 dB at worst (18.11 dB at L = 64)
(``identify_noise_gain``)
automatic step against the model's           Q4.12 and       0.92896 against 0.92900 and 0.93201
2 g/(Jmin + Jmax) (``identify_auto_step``)   Q3.13 steps     against 0.93200 at g = 0.93225, Jmin
                                                             and Jmax at most 0.00006 from the model
closed-loop NMSE, alignment estimated,       -40 dB          -56.6 dB at the plant's delay of 0.0859
40 dB ORx SNR, L = 8                                         samples, ACLR -66.8 dB (-32.4 dB at
(``identify_align_loop40``)                                 zero fraction)
closed-loop NMSE, alignment estimated,       +3 dB           -54.3 dB, 2.3 dB worse than its 40 dB
20 dB ORx SNR, L = 64, against 40 dB                         run, ACLR -63.2 dB (-32.4 dB at zero
(``identify_align_loop20``)                                 fraction)
closed-loop NMSE, peak at full scale         -40 dB          -45.8 dB at the plant's delay of 0.0931
(``identify_peak_full``)                                    samples, ACLR -51.3 dB (-31.7 dB at zero
                                                            fraction)
closed-loop NMSE, peak 20 dB below full      -40 dB          -58.5 dB at the plant's delay of 0.0772
scale (``identify_peak_backoff``)                            samples, ACLR -71.2 dB
correlator saturation count, both peak       0               0 with the peak at full scale
tests
steps 1.9 and 2.5 times 1/Jmax               model's         none; one rerun in iteration 4, as the
(``identify_step_bound``)                    detections      model
closed-loop NMSE, linear law, K = 6, L = 8  -40 dB          -57.7 dB, ACLR -67.1 dB
at 40 dB ORx SNR (``identify_linear``)
closed-loop NMSE, gain law, same settings   -40 dB          -57.7 dB, ACLR -67.2 dB
(``identify_gain``)
candidate NMSE register against the model   0.1 dB          0.06 dB (linear), 0.05 dB (gain)
baseline NMSE register against the model    0.1 dB          0.00 dB
actuator NMSE after commit, top level       -60 dB          -60.8 dB, bit-exact
(``identify_bitexact``)
LUT read back against the LUT generator     exact           768 of 768
pairs from two selections, first job        none            none, flip at yd pair 0
averaged OBS against the model's sum        exact           2,048 of 2,048, D = 94 and 95
rollback with MARGIN = 0xFFFF               live set kept   kept, traffic unchanged
divergence at 1.5, 3 and 5 times 1/Jmax     model's         none; one rerun in iteration 3 then
(``identify_diverge``)                      detections      rollback; one rerun in iteration 2 then
                                                            ERR_DIVERGED, as the model
OBS with overrange in repetitions 1 and 2   exact           2,048 of 2,048 over repetitions 0, 3,
(``identify_overrange``)                                    4 and 5, NMSE register within 0.01 dB
blanked ORx and PA trip                     capture         both ERR_CAP_REJECTS, live set kept,
(``identify_blanking``)                     rejects         4,500 clocks from blanking to the
                                                            interrupt
OBS with repetition 1 slipped               exact           2,048 of 2,048 over repetitions 0, 2,
(``identify_slip``)                                         3 and 4
slip before verification and between        capture         both ERR_CAP_REJECTS, live set kept,
iterations (``identify_slip``)              rejects in      logged in PHASE_VERIFY and
                                            its phase       PHASE_CAPTURE
slip at loop fraction 0.48 and 0.50         exact           repetition 1 rejected and no other,
(``identify_slip_half48``, ``_half50``)                     estimated delays 94.4798 and 94.4993
one-sample slip of a whole live shot near   rejected,       late and early slip each counted once
one half, and of a baseline repetition      retaken         and retaken at 72.4994 and 72.5254,
(``identify_slip_tone``)                                    clean shots kept, repetition 1 left out
                                                            of 1,024 exact sums; the live cases as
                                                            well on the Small-cell build
IDENTIFY twice at loop delay 80 + f,        no rejection,   8 of 8 without a rejection, worst error
f = 0.5 to 0.9 (``identify_realign``)       0.005 samples   +0.0023 (Small-cell -0.0016)
REF after a capture of another chain        exact           8 of 8 captures of 512 pairs (Small-cell
(``identify_ref_chain``)                                    7 of 7)
clean six-tone comb at loop delay 73, the   no rejection    none in the three sets, lags 0.925 : 1 :
alignment known                                             0.939 (set c 0.943 : 1 : 0.955), slip
(``identify_slip_comb``)                                    rule 0.943 to 0.957 at most, in both
                                                            builds
watchdog or ABORT during a live shot, then  next MONITOR    1,307 MONITOR jobs as specified, NMSE
a normal MONITOR (``identify_slip_fail``)   normal          -19.09 dB (Small-cell -19.08 dB) from
                                                            REF and OBS, in both builds
slip in the live captures of MONITOR,       capture         ERR_CAP_REJECTS in PHASE_CAPTURE,
the first TRACK capture and a TRACK         rejects         PHASE_CAPTURE and PHASE_VERIFY, 4 slips
segment (``live_slip``)                                     each, live set kept
live captures without a slip                none            none in 1 MONITOR and 9 TRACK captures,
(``live_slip``)                                             TRACK committed
tone with SOLVER_* at reset values          condition       ERR_CONDITION in PHASE_SOLVE, live
(``identify_narrowband``)                   failure         set kept
zero traffic with SOLVER_LOADING at 0       pivot failure   ERR_PIVOT in PHASE_SOLVE after 26,882
(``identify_pivot``)                                        clocks, live set kept
valid gaps from the baseline, norm limit     capture         ERR_CAP_REJECTS in PHASE_BASELINE (4
1e-10, saturating LUT values                rejects, norm   gap rejections, 0 overrange),
(``identify_job_errors``)                   failure, count  ERR_NORM in PHASE_SOLVE, live set kept,
                                                            190 LUT values saturated, set verified
                                                            and committed, no log entry
DPD enable and disable from 8 clocks        flips at        34 of 34 at a strobe, no mixed pair,
before to 8 after a strobe                  strobes         one arm latency fits every flip
(``identify_swap_strobe``)
ABORT time in 31 job phases                 256 + W         31 within, closest 1,130 of 1,280
(``identify_abort_phases``)                                 clocks (IDENTIFY in UPDATE)
ABORT of an armed trial, no strobes,        256             13 clocks for TRACK and for
no strobe timeout                                           IDENTIFY, live set kept
(``identify_abort_armed``)
traffic after the ABORT of an armed trial   exact           6,218 pairs (TRACK) and 47,157 pairs
against the bit-exact model on the live                     (IDENTIFY) exact, of which 6,212 and
LUTs (``identify_abort_armed``)                             47,065 differ on the candidate
candidate pairs in the IDENTIFY playback    none            none among 45 playback pairs, next
after the armed status read                                 repetition start 398 clocks after the
(``identify_abort_armed``)                                  ABORT
live NMSE register against the model,       0.1 dB          0.01 dB (D = 94), 0.00 dB (D = 95)
MONITOR (``monitor_delay``)
live NMSE register against the closed loop  3 dB            -55.21 and -55.13 dB against -57.03 dB.
at 60 dB ORx SNR (``monitor_delay``)                        D applied twice: +3.17 and +3.23 dB
MONITOR spread over 8 segments at 40 dB     measured        0.42 dB (-40.95 to -40.53 dB), MARGIN
ORx SNR (``monitor_spread``)                                1.00 dB
resets in every phase of IDENTIFY and       reset state     22 resets (IDENTIFY phases 1 to 4 and 6
TRACK (``reset_phases``)                                    to 14, TRACK phases 4, 6 to 9 and 11 to
                                                            14), 836 pairs exact after them, no
                                                            reset clock with ``o_dac_valid`` or
                                                            ``PREADY`` high, IDENTIFY committed
closed loop restored after drift, TRACK     within 3 dB in  commanded: -57.0, drift -30.9, rounds
with mu = 1 (``track_drift``)               4 rounds        -41.0, -50.6, -58.3 dB. Timer: drift
                                                            -30.8, rounds -40.2, -49.3, -56.6 dB
the same with a PA gain of 2                within 3 dB in  commanded: -53.5, drift -30.8, rounds
(``track_drift_gain2``)                     4 rounds        -42.4, -53.4 dB. Timer: drift -30.4,
                                                            rounds -41.3, -51.4 dB
the same at 40 dB ORx SNR                   within 3 dB in  commanded: -56.8, drift -30.9, rounds
(``track_drift_snr40``)                     4 rounds        -41.1, -50.2, -56.7 dB. Timer: drift
                                                            -30.8, rounds -40.2, -49.3, -56.6 dB
==========================================  ==============  =========================================

The 20 dB SNR case with L = 64 is ``identify_align_loop20``. At zero
fraction the closed loop of the tests that estimate the alignment sits near
-33 dB, because the PA output lags yd by the group delay of the PA (0.08 to
0.09 samples). At the
plant's true delay the same runs reach -53 dB. The model aligns the
captures with the Farrow taps of the observation unit. With its own
least-squares filter instead, it put the candidate NMSE 0.10 dB away from
the register in both laws (-48.98 dB against -48.88 dB for the linear law).

At 40 dB ORx SNR the first two rounds of each drift commit and the next two
end with ERR_NOT_BETTER, so the closed loop stays near -49.5 dB, better than
the -40 dB target but short of the 3 dB that ``track_drift`` allows. Once the
live set is near -50 dB, the NMSE of a single live verification capture is
set by the ORx noise for both sets, and the candidate cannot beat the live
set by the 1 dB margin.

``make test-track_gain_model`` repeats the drift of ``track_drift`` in the
reference model (ILC, GMP fit, the PA of the plant, one live shot per
verification and the commit rule with a 1 dB margin), once with the
tracking pass writing gamma times e and once with e alone. The results
below decide which test would catch a tracking pass that leaves out the loop
gain. With a PA gain of 1 the loop gain of the linearized PA is close to 1,
so e alone converges as fast as gamma times e and ``track_drift`` would pass
such a fault. With a PA gain of 2 every round of e alone overshoots and is
rolled back, so ``track_drift_gain2`` catches it. The script fails if either
of these conclusions changes.

====================  ==========  ========================  ====================================
PA gain, ORx SNR      Pass        Closed loop (dB)          Rounds (dB) and the track_drift rule
====================  ==========  ========================  ====================================
1, 60 dB              gamma e     -61.1, drift -30.9        -41.1, -50.9, -58.9, passes
1, 60 dB              e           -61.1, drift -30.9        -45.4, -58.8, passes
1, 40 dB              gamma e     -61.0, drift -30.9        -41.0, then -50.4 three times, fails
1, 40 dB              e           -61.0, drift -30.9        -44.9, then -55.7 three times, fails
2, 60 dB              gamma e     -67.0, drift -30.9        -42.7, -53.9, -63.4, -67.9, passes
2, 60 dB              e           -67.0, drift -30.9        -30.9 four times, fails
2, 40 dB              gamma e     -66.7, drift -30.9        -42.6, then -53.2 three times, fails
2, 40 dB              e           -66.7, drift -30.9        -30.9 four times, fails
====================  ==========  ========================  ====================================

``identify_slip`` checks that the verification capture that fails on the
slip is logged with PHASE_VERIFY, in which it ran. ``identify_abort_phases``
passes in all 31 phases. The two TRACK jobs with the strobes stopped end 13
and 46 clocks after the ABORT, without waiting for the ``STROBE_TIMEOUT`` of
20,000, and the VERIFY job is not part of the sweep.

The corner-case tests read the rejection counts of the last capture in
``CAP_REJECTS`` and expect them exactly. The narrowband test sets
``CAP_SLIP_COHERENCE`` to 0xFFFF because on a tone the slip check compares
two equal lags. The swap test drives the arm by ``CH_CTRL.DPD_EN``, whose
latency from the APB write to the arm is not specified, so it shows one
consistent latency rather than the exact clock of the arm.

Small-cell identification tests
-------------------------------

The Small-cell build has its own identification tests, compiled only into
``build/top_tb/small``. They use the tasks of the Macro tests where these
fit one memoryless branch, and their common sequence is in
``dv/tb/identify/ozk_tb_test_small_identify.svh``. ``score_small.py``
scores them against ``ozk_model.bin_fit`` and the bit-exact actuator model.
The make rules are in ``dv/mk/top_small_identify.mk``.

Chain 0 carries the N = 2,048 NR signal of the Macro tests. The PA is the
static part of the plant (its filters cleared, gain 1.0) behind the 10-bit
ORx at 40 dB SNR, with the delay, fraction, gain and phase of the Macro
setup. IDENTIFY runs the linear law with L = 8, K = 6 and gamma = 1/Jmax on a
REF loaded by REF_CAPTURE (``USE_REF``). ``TRACK_MU`` is 0.5, and
``ILC_AMP_THRESHOLD`` and ``MARGIN`` keep their reset values (1024 LSB and
1 dB). For tracking, the PA gain and phase then drift by -0.8 dB and 6
degrees with a time constant of 2,000 samples, and the tests wait 12,288
clocks (12 time constants) before the first TRACK.

The x of a live capture cannot be read back, because the verification
capture of the same TRACK overwrites REF within a few thousand clocks. The
scoring takes x as the rotation of one traffic period with the largest
correlation to the error in PLAY0, and it requires a normalized correlation
of at least 0.5. This holds while the error follows x, as after a gain and
phase drift, and a TRACK on a well-linearized chain would fail this check.

``small_slope`` starts from a random initial state (Verilator
``+verilator+rand+reset+2``), runs the identification of ``small_identify``
and then reads the slope table of the live bank of chain 0 through the slope
window. Every entry must equal the slope table of the model's fit and the one
derived from the LUT read back, the table of chain 1 must read zero, every
other bank must show its ``SLOPE_VALID`` flag clear, and a write into the
live bank and a write with two strobes must be refused and logged with their
chains. A TRACK then runs with ``TRACK_AMP_THRESHOLD`` at 5,120 while
``ILC_AMP_THRESHOLD`` stays at 1,024. Its candidate must equal the model's
update at 5,120, and the model's updates at the two thresholds must differ, so
the check tells the two registers apart. During the TRACK one slope read is
made between every two status polls. A read must return the table read before
the job, or be refused with a poll on either side showing PHASE_FIT, and the
test needs at least one read of each kind. After the job both banks must be
valid and the live bank must hold the table read before the job.
``make test-small_slope`` passes with 64 of 64 slope entries equal to the
model, 1,807 reads served and 648 refused during the TRACK, and a candidate
equal to the model in all 64 nodes, 9 of which differ at 1,024.

Four tests check that the slope table belongs to its bank. Each starts with
the identification of ``small_identify`` and ends with one TRACK after the
drift above, scored like ``small_track`` against the model's update from the
live LUT and the slope table that the live bank must hold. The scoring also
computes the model's update with a second table where the test has one, and
the two updates must differ, so the check tells the tables apart.

``small_rollback`` steps the PA by -0.8 dB and 6 degrees, runs a second
IDENTIFY with ``MARGIN`` = 0xFFFF and steps the PA back once the job shows
PHASE_TRIAL, so the candidate loses against the live set and is rolled back.
The live bank must keep the model's slope table of the first fit, and the
shadow bank must hold the model's table of the rejected LUT, which must
differ from it. The TRACK is scored with the live table, and the rejected
table is the second one.

``small_load`` writes the slopes of nodes 0 to 62 into the shadow bank, then
the identified LUT, then the slope of node 63. ``SLOPE_VALID`` must stay
clear until the last write, a slope write into the live bank must be refused
with ``ERR_REFUSED_WRITE``, and the table must read back as written. VERIFY
with ``MARGIN`` = 1 commits the load. The TRACK is scored with the loaded
table, and the table of the fit is the second one.

``small_abort_phases`` is ``identify_abort_phases`` on the Small-cell build,
with VERIFY added. It starts with the identification of ``small_identify``
made with the alignment estimated over 16 lags, so that the live set and
every later candidate are scored under an estimated alignment, and sets
``MARGIN`` to 0xFFFF. IDENTIFY with the alignment estimate (K = 2, L = 1),
TRACK, REF_CAPTURE, MONITOR and VERIFY are run once each, and then aborted in
every phase they showed. Before each VERIFY the identified LUT and slope table are
loaded over APB, and the shadow bank is discarded after it. A complete
IDENTIFY, TRACK or VERIFY must end with ``ERR_NOT_BETTER``. An aborted job
must end with ``ERR_ABORTED``, ``JOB_ERROR`` and one log entry (or with its own
result in PHASE_RESTORE), within ``256 + W`` clocks, and leave bank 0 live
and committed. PHASE_LUT lasts under three clocks, so it is tried up to four
times, each start one clock later than the one before.

``small_corners`` starts with the identification of ``small_identify`` and
sets ``MARGIN`` to 0xFFFF. Four IDENTIFY jobs with one iteration
must each be rolled back with ``ERR_NOT_BETTER`` in PHASE_DECIDE: L = 64 and
N = 1,024 under the gain law with ``CH_PEAK_LIMIT`` at 0x2000, L = 32 and
N = 1,024, and L = 1 with N = 4,096 and 8,192. With ``CAP_REJECT_LIMIT`` = 3
and L = 2 the ORx is blanked from the first PHASE_CAPTURE, and the job must
end with ``ERR_CAP_REJECTS`` in that phase and four blanking rejections. Last,
the PA gain is raised to 1.6 and the steps of ``diverge.txt`` that stay above
2/Jmax after their halvings (5/Jmax) are run with five iterations. A job must
end with ``ERR_DIVERGED`` where the model's ``run_ilc`` aborts, or where the
step bound of ``CH_LOOP_GAIN`` aborts it, and log no ERR_DIVERGED where
neither does. Every job must leave bank 0 live and committed.

``small_diverge_slow`` runs a step just above 2/Jmax whose error grows
slowly. Chain 0 carries 12 tones on the bins of a 1,024-sample period within
+-0.12 of the sample rate, with a peak of 0.6 (``diverge_slow_cases.py``,
``make align-truth``). The PA is memoryless,
``y = x (1 + a1 |x|^2 + a2 |x|^4)`` with ``a1 = -0.18 + 0.07j`` and
``a2 = 0.04 - 0.02j``, the loop delay is 83.11 samples and the ORx SNR
60 dB. A first IDENTIFY estimates the alignment (K = 1, L = 4,
N = 1,024), and ``CH_CTRL`` is then cleared. ``CH_ALIGN_STEP`` is set to
2.2/Jmax from the ``CH_LOOP_GAIN`` it left, and a second IDENTIFY runs with
K = 6, L = 4, N = 1,024, the linear law and ``ALIGN_FIXED``, every other
setting at reset. The scoring takes the last period that the PA puts out in
the capture of each iteration and scores it against yd with the best complex
gain and circular fractional delay. The divergence must be flagged (an
update pass rerun, or ERR_DIVERGED) at the latest in the iteration whose
error is more than twice the smallest since iteration 2. After a halving
the error must not double again over its smallest since the halving unless
the job ends with ERR_DIVERGED by then, and in a job that goes on the last
error may lie at most 1 dB above that smallest value. The tone phases are
drawn from seed 7, whose error doubles within the six iterations when no
detection is made, while most seeds grow more slowly. The model of
``diverge_slow_cases.py``, aligned exactly, gives -37.0 to -33.4 dB over
iterations 1 to 6 without the bound and a halving in iteration 1 with it,
after which the error settles near -54 dB. ``identify_diverge_slow`` runs the same sequence on
the Macro build with the PA with memory, the 1,024-sample NR signal of the
identification tests, a loop delay of 94.3 samples and 2.5/Jmax.

``small_auto_gain`` and ``identify_auto_gain`` check the automatic step at
init gains below 1.0. Chain 0 carries the tones of ``small_diverge_slow``. On
the Small-cell build the PA is the memoryless one of that test and the loop
delay is 83.11 samples. On the Macro build the PA has the one-sample memory
term ``x(n-1) (b0 + b1 |x(n-1)|^2)`` added, with ``b0 = 0.07 - 0.025j`` and
``b1 = -0.03 + 0.01j``, and the loop delay is 97.37 samples. The ORx SNR is
60 dB in both. Four IDENTIFY jobs run with ``ILC_INIT_GAIN`` at 0x2000,
0x1000, 0x0C00 and 0x0800 (1.0, 0.5, 0.375 and 0.25), each with K = 6, L = 4,
N = 1,024, the linear law, ``AUTO_STEP`` set, ``ALIGN_FIXED`` clear and
``MARGIN`` at 0. The other ILC and capture settings keep their reset values,
and the Macro build sets the solver loading and norm limit of the
identification tests. ``CH_ALIGN_STEP`` is cleared before each job and
``CH_CTRL`` after it, so every job starts from bypass.

After each job the testbench reads ``ILC_INIT_GAIN`` (g) and ``CH_LOOP_GAIN``
and forms ``min(65535, floor((g << 13) / (Jmin + Jmax)))`` from the words.
``CH_ALIGN_STEP`` must equal it and meet the step bound
``step * JMAX <= g << 13``. Every iteration must show its update pass, none
may be rerun, counted as in ``identify_diverge``, and no ERR_DIVERGED may be
logged. With ``MARGIN`` at 0 the decision commits every candidate, and a
bypass live set puts no floor on the verified peak, so each job must end with
ERR_NONE and JOB_DONE. Both tests pass on their own PASS line. A step of
2/(Jmin + Jmax), which leaves out the init gain, fails them. It lies over the
bound at 0.5 and 0.375 and is halved in iteration 1, and at 0.25 its half is
over the bound as well, which ends that job with ERR_DIVERGED.

``small_abort`` sends ABORT to a second IDENTIFY after 80 slope writes of its
fit. The bin fitter must see the abort after more than 64 and fewer than 128
slope writes, that is while it inverts the segments. The job must end with
``ERR_ABORTED``, the shadow bank's flag must be clear, the live table must be
unchanged and 4,096 clocks of traffic must leave bit-exactly through the live
set before the TRACK.

``small_phases`` reads ``JOB_STATUS`` back to back while the bin fitter runs.
A read counts when the fitter is busy both before and after it. IDENTIFY must
show PHASE_BASELINE and then at most PHASE_FIT, and TRACK only PHASE_FIT, as
the sequencer description gives. ``small_rollback`` applies the same check to
its second IDENTIFY.

Four tests drive a job into a failure or a rollback that the tests above
leave out. Except for ``small_out_of_window``, each starts from a set that
an IDENTIFY with K = 2 and L = 2 commits into bank 0 at a ``MARGIN`` of 0.
The failed job must end with its code, ``JOB_ERROR`` and no ``JOB_DONE``, and
exactly one log entry with that code in the phase given below. It must then
leave the live set as it was: bank 0 live and committed with its owner, bank
1 not committed, ``SLOPE_VALID0`` set, the slope table and ``CH_PEAK_BANK0``
as before the job, and one traffic period of 1,024 pairs at the DAC equal to
the period recorded before the job.

``small_gap`` sets ``CAP_REJECT_LIMIT`` to 3 and runs a second IDENTIFY, in
which the plant drops ORx valid from the first PHASE_CAPTURE seen until the
job ends. The job must end with ``ERR_CAP_REJECTS`` in PHASE_CAPTURE before
any update pass, and ``CAP_REJECTS`` must read four gap rejections and
nothing else. The plant drives random overrange flags on the invalid pairs,
which the interface specification says are ignored, so an overrange count
fails the test.

``small_pivot`` runs TRACK with ``TRACK_AMP_THRESHOLD`` at 0xFFFF, above
every sample of the traffic, so the bin fitter fills no node. The job must
end with ``ERR_PIVOT`` in PHASE_FIT, show neither PHASE_TRIAL nor
PHASE_VERIFY, and leave ``SLOPE_VALID1`` clear. A TRACK at the reset
threshold of 0x0400 must then commit into bank 1 with a complete slope
table, so the threshold alone decides the failure.

``small_low_drive`` first checks that ``CH_PEAK_BANK0`` equals the largest
``I^2 + Q^2`` of the traffic file, of which REF holds one whole period. The
traffic is then scaled to a peak of 0.3 of full scale, and the testbench
checks that its peak power lies below the floor
``floor(P_live * PEAK_TOLERANCE / 2^16)`` at the reset tolerance of 0x8000.
With ``MARGIN`` at 0 the NMSE comparison always passes, so the next
IDENTIFY must verify its candidate and end with ``ERR_LOW_DRIVE`` in
PHASE_DECIDE. The rolled-back candidate keeps its complete slope table in
bank 1. With ``PEAK_TOLERANCE`` at 0 the same IDENTIFY must commit into bank
1 and keep the peak power of the scaled traffic in ``CH_PEAK_BANK1``.

``small_out_of_window`` estimates the alignment (``ALIGN_FIXED`` clear,
K = 1, L = 2) with a search window of lags 90 to 105, whose guard lags are
89 and 106. The ORx fraction is 0 and ``MARGIN`` is 0. The loop delay is
placed on lags 90, 89, 105 and 106 in turn. On 90 the IDENTIFY must commit,
and on 105 it is aborted once it shows PHASE_UPDATE. Both must leave
``KNOWN`` set with the estimate within 0.5 samples of the plant's delay. On
either guard lag the job must end with ``ERR_OUT_OF_WINDOW`` in PHASE_ALIGN,
run no update pass, clear ``KNOWN`` and keep the set committed on lag 90.

Each of the four fails when its stimulus is taken out, which was run on a
copy of the testbench: ORx valid left high, the TRACK threshold left at
0x0400, ``PEAK_TOLERANCE`` written to 0 before the low-drive job, or the
window widened to lags 89 to 106. The job then ends with ERR_NONE, and the
checks of the code, the interrupt, the log entry and the kept live set
fail.

====================================  ===================================================================
Target                                Result
====================================  ===================================================================
``make test-small_rollback``          second IDENTIFY rolled back (``ERR_NOT_BETTER``) with all 64
                                      slopes apart from the live table, live table kept, TRACK
                                      candidate 64 of 64 equal to the model, 33 nodes differ with the
                                      rejected table
``make test-small_load``              64 loaded slopes read back, VERIFY committed, TRACK candidate
                                      64 of 64 equal to the model, 33 nodes differ with the fit's table
``make test-small_abort``             ABORT seen after 80 of 128 slope writes, ``ERR_ABORTED``, live
                                      table kept, 3,996 traffic pairs exact, TRACK candidate 64 of 64
                                      equal to the model
``make test-small_phases``            IDENTIFY showed PHASE_BASELINE only, because the fit ended before
                                      the baseline, and TRACK PHASE_FIT only
``make test-small_diverge_slow``      2.2/Jmax (Jmax 1.0393) halved by the bound in iteration 1 (one
                                      update rerun), then -37.0, -50.3, -50.7, -50.4, -50.2 and
                                      -50.4 dB at the PA output, code 0
``make test-identify_diverge_slow``   2.5/Jmax (Jmax 1.1597) halved by the bound in iteration 1 (one
                                      update rerun), then -29.6, -51.7, -65.2, -66.6, -66.3 and
                                      -66.8 dB at the PA output, code 0
``make test-small_auto_gain``         step equal to the formed value at all four init gains (0x1FFC,
                                      0x0FDA, 0x0BF3, 0x07F5), Jmin 0.929 to 0.973, Jmax 1.041 to
                                      1.082, gamma * Jmax / g 1.036 to 1.076, no update rerun (630 to
                                      657 clocks a pass), code 0 in all four, candidate NMSE -50.8 to
                                      -39.3 dB, about 149,600 clocks of the 250,000 allowed
``make test-identify_auto_gain``      step equal to the formed value at all four init gains (0x1F9B,
                                      0x100D, 0x0C18, 0x07F9), Jmin 0.872 to 0.893, Jmax 1.112 to
                                      1.132, gamma * Jmax / g 1.110 to 1.120, no update rerun (630 to
                                      657 clocks a pass), code 0 in all four, candidate NMSE -55.3 to
                                      -50.2 dB, about 192,900 clocks of the 300,000 allowed
``make test-small_gap``               ``ERR_CAP_REJECTS`` in PHASE_CAPTURE with ORx valid dropped 2,172
                                      clocks into the job, ``CAP_REJECTS`` 0x00000400 (four gap
                                      rejections), live set kept, about 35,900 clocks of the 80,000
                                      allowed
``make test-small_pivot``             ``ERR_PIVOT`` in PHASE_FIT at a traffic peak of 16,907, live set
                                      kept, TRACK at 0x0400 committed, about 62,400 clocks of the
                                      130,000 allowed
``make test-small_low_drive``         kept peak 285,856,666 equal to the file's, ``ERR_LOW_DRIVE`` at a
                                      peak of 96,638,897 against the floor 142,928,333, live set kept,
                                      committed at ``PEAK_TOLERANCE`` 0 with 96,638,897 kept, about
                                      77,700 clocks of the 160,000 allowed
``make test-small_out_of_window``     lags 90 and 105 found 0.0085 and 0.0089 samples from the plant,
                                      lags 89 and 106 ``ERR_OUT_OF_WINDOW`` with ``KNOWN`` clear, live
                                      set kept, about 52,800 clocks of the 120,000 allowed
====================================  ===================================================================

Design-review tests
-------------------

These tests cover the cases of the second reading in the design review. They
run on the identification setup above with N = 2,048 and K = 4, and their make
rules are in ``dv/mk/top_review.mk``. The true NMSE in this table is that of
the PA output against the chain input at the forward latency, taken from the
plant over 4,096 clocks of traffic, so it carries no ORx noise.

============================  ==================================================================
Test                          Stimulus and checks
============================  ==================================================================
identify_enable_hold          IDENTIFY to a commit (L = 1), then TRACK with DPD disabled as soon
                              as the job shows a phase. Every ``CH_STATUS`` read while the job
                              owns the chain must show the disable held and no bypass selection,
                              the TRACK live NMSE must lie at least 6 dB below the bypass score
                              of the first baseline, and after the job the chain must settle in
                              bypass with every traffic pair equal to its input. Then IDENTIFY
                              from bypass with DPD enabled in the job. The enable must be held,
                              the most recently committed bank must never be selected in the
                              job, the baseline must score bypass within 1 dB, and the chain
                              must end on the new bank after a commit, or on the previous bank
                              after a rollback.
identify_lut_load_track       IDENTIFY to a commit, then a unity set written through the LUT
                              window into the shadow bank. The bank must be loaded, owned by APB
                              and without its theta-valid flag. VERIFY with ``MARGIN`` = 1
                              commits it. A commanded TRACK must then end with
                              ``ERR_NO_COMMITTED``, logged in PHASE_IDLE, and timer visits with
                              only ``AUTO_CTRL.TRACK`` set must start no job. The live theta, the
                              shadow LUT and one period of traffic output must stay unchanged.
identify_reidentify_baseline  IDENTIFY to a commit (L = 4) with the candidate LUT read during the
                              verification, then a second IDENTIFY aborted in PHASE_TRIAL. Every
                              DAC pair is classed as bypass of yd or as the bit-exact model of
                              the live LUT on yd. The OBS bank that equals four clean
                              repetitions of the logged ORx stream after PHASE_BASELINE must be
                              fed only by live-set pairs (20 clocks earlier, 16 clocks of guard
                              each side). Its NMSE register must agree within 0.1 dB with the
                              model's NMSE of that capture and lie at least 6 dB below the
                              bypass score.
identify_low_drive            IDENTIFY to a commit at full drive (L = 2), then IDENTIFY with the
                              traffic scaled to a peak ``|yd|`` of 0.3 of full scale, margin
                              0 dB. The second set must not replace the first, which stays live
                              with its theta. The scoring script reads REF after each job and
                              requires the kept peak of the live bank to equal the largest
                              ``I^2 + Q^2`` of the first REF after both jobs, and an
                              ``ERR_LOW_DRIVE`` to come with a second REF peaking below the
                              floor of ``PEAK_TOLERANCE``.
identify_track_noisy          IDENTIFY to a commit (L = 4), a PA step of 0.1 dB and 1 degree,
                              the ORx SNR lowered to 20 dB, ``TRACK_MU`` of 0.5 and a margin of
                              1 dB. The TRACK live segment runs at 3 dB below the load, which
                              returns to full once the job reaches PHASE_FIT. A commit is an
                              error when the true NMSE after it is not better than the live
                              set's by the margin. After a rollback the live bank and its theta
                              must be unchanged. The scoring script compares
                              ``CH_NOISE_ENERGY`` after the IDENTIFY with the noise the plant
                              injects at 40 dB, as the sequencer description gives it, and
                              requires the TRACK to leave it unchanged.
============================  ==================================================================

================================  ===================================  ========================================
Test                              Expected                             Measured
================================  ===================================  ========================================
``identify_enable_hold``          held, applied after the job          passes. TRACK rolled back, live NMSE
                                                                       -40.8 dB against bypass -18.6 dB, then
                                                                       bypass on 2,048 of 2,048 pairs.
                                                                       IDENTIFY baseline -18.6 dB, committed,
                                                                       new bank live
``identify_lut_load_track``       TRACK refused, live LUT unchanged    passes, ``ERR_NO_COMMITTED``, no timer
                                                                       job, traffic unchanged
``identify_reidentify_baseline``  live set scored, no bypass pair      passes, 4,176 pairs feed the capture,
                                                                       none bypass. Register -46.42 dB against
                                                                       the model's -46.48 dB
``identify_low_drive``            low-drive set refused                passes, ``ERR_LOW_DRIVE``. Full-drive
                                                                       NMSE -54.96 dB before and after, kept
                                                                       peak 285,856,666 equal to the model
``identify_track_noisy``          no commit of a truly worse set       passes, ``ERR_NOT_BETTER``. Registers
                                                                       live -20.79 dB and candidate -20.82 dB,
                                                                       true NMSE -33.85 dB before and after,
                                                                       noise energy +1.26 standard deviations
                                                                       from the plant's
================================  ===================================  ========================================

The figures are from ``make test-identify_<name>`` of each test.

Mode changes
------------

Changes of selection and of source at the top level are covered by the
tests in the table below. ``identify_modes`` runs on the identification
setup with N = 2,048, L = 1 and K = 1. It writes a fixed set into the shadow
bank through the LUT window (on branch 0 a gain rising from 1.0 to 1.25 with
up to 0.15 rad of phase at full scale, on the other branches constants of at
most 0.02) and then runs these steps:

#. An enable right after reset, after the APB load and after
   ``CH_CTRL.DISCARD``.
#. VERIFY of the load with ``MARGIN`` = 0xFFFF, which must roll back to
   bypass, with the limit lowered to 7,000 when PHASE_VERIFY is seen, then an
   enable.
#. VERIFY of the load with ``MARGIN`` = 0, which must commit bank 0.
#. The limit lowered to 6,000 in traffic for 300 clocks, then DPD disabled
   and enabled.
#. IDENTIFY from the live bank with ``MARGIN`` = 0xFFFF, which must roll
   back to bank 0, with the limit at 13,000 from PHASE_CAPTURE to
   PHASE_UPDATE while u1 plays in bypass.
#. DPD disabled, then a write of ``CH_BRANCH_CFG`` with the value it holds,
   then an enable.

Each refused enable must answer ``PSLVERR``, log one ``ERR_NO_COMMITTED``
entry in PHASE_IDLE, leave ``CH_CTRL.DPD_EN`` at 0 and the chain in bypass
with nothing armed or held. Bank states and owners are checked after every
step against the bank manager description.

``score_modes.py`` then rebuilds the actuator input of every traced clock. A
clock carries traffic where the DAC pair ``ACT_LATENCY`` clocks later equals
the model output of that clock's traffic pair, and playback where it equals a
playback pair of the running job in bypass or, for yd, its steady-state
output through a bank. yd is the traffic period rotated to REF sample 0,
which the test reads during each job, u1 follows from yd by the init pass
rule of the ILC document, and u2 is read from PLAY1 after the job. A clock
whose output matches none of these (a limited pair, or a bank output whose
tap line still holds the other source) takes the candidate that makes the
outputs from it on match. The model then runs on that input with both banks
loaded and the limit register sampled 20 and 25 clocks after each pair
entered, under bypass, bank 0 and bank 1. The checks are:

* every valid DAC pair equals the model under one selection at exactly
  ``ACT_LATENCY``, and no pair has lanes of two selections,
* traffic pairs leave with the valid bit they entered with,
* the selection changes only at a frame strobe (a valid slot strobe in
  traffic, the first pair of a repetition in playback), in the order
  bypass, bank 0, bypass, bank 0, bypass, bank 0, bypass, bank 0, bank 1,
  bank 0, bypass,
* no output sample exceeds the limit held at the guard stage, the lowered
  limits act on traffic and on playback pairs, and ``CH_GUARD_COUNT`` equals
  the model's count of guard clamps, which must not be zero,
* PLAY0 equals the init pass rule applied to yd, and the candidate LUT read
  through the window equals the LUT generator applied to the candidate theta.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Case
     - Test
     - Checked
   * - DPD enable and disable in traffic
     - ``identify_modes``, ``identify_swap_strobe``
     - Every pair bit-exact under one selection at 28 clocks, flips at slot
       strobes (``identify_modes``). Writes from 8 clocks before to 8 after a
       strobe, flips at strobes, one arm latency, pairs classed only as
       bypass or not bypass (``identify_swap_strobe``).
   * - Enable refused without a committed bank
     - ``identify_modes``, ``top_regs``, ``actuator_bank``
     - After reset, after an APB load, after a discard, after a rolled-back
       VERIFY and after a configuration write: ``PSLVERR``, the log entry,
       ``CH_CTRL.DPD_EN``, no arm, traffic in bypass bit-exact.
   * - Datapath configuration write empties both banks
     - ``identify_modes``, ``actuator_bank``
     - Bank states, owners and theta-valid flags, the enable after it
       refused, traffic bit-exact through the write.
   * - Source switch with pairs in flight
     - ``identify_modes``, ``identify_selection``
     - VERIFY from bypass (rollback and commit) and IDENTIFY from a live
       bank, with trial and rollback in playback. Every pair bit-exact,
       including those whose tap line holds both sources
       (``identify_modes``). The first IDENTIFY after reset, with 8 pairs of
       neither kind allowed at the return to traffic (``identify_selection``).
   * - Peak limit lowered in traffic
     - ``top_peak_limit``, ``identify_modes``
     - In bypass with every placement of limiter and guard tried
       (``top_peak_limit``). With DPD live, at the documented clocks 20 and
       25, with the guard count (``identify_modes``).
   * - Peak limit lowered in playback
     - ``identify_modes``
     - yd through the candidate bank in VERIFY and u1 in bypass in IDENTIFY,
       at the documented clocks, with the guard count.
   * - ABORT of a tracking trial with slot strobes stopped
     - ``identify_abort_phases``, ``track_timeout``
     - Strobes stopped from PHASE_SOLVE and ABORT in PHASE_TRIAL before the
       flip, and strobes stopped and ABORT in PHASE_VERIFY after it, where
       ``CH_TIMEOUT_COUNT`` must not move. ERR_ABORTED, JOB_ERROR, one log
       entry, T within 256 + W, and the live selection, bank states, owners,
       theta and one traffic period as before (``identify_abort_phases``).
       The same for an armed TRACK and IDENTIFY trial with
       ``STROBE_TIMEOUT`` at 0, where the traffic after the ABORT must equal
       the bit-exact actuator model on the live LUTs and no output pair may
       come from the candidate (``identify_abort_armed``). A TRACK that
       rolls back by itself with the strobes stopped, so that all six flips
       wait for the timeout (``track_timeout``).

================================  =========================================================
Test                              Measured
================================  =========================================================
``identify_modes``                74,292 valid DAC pairs equal to the model under one
                                  selection, none mixed. 10 flips, each at a frame strobe,
                                  in the expected order. 179 traffic and 3,326 playback
                                  pairs limited, no sample above the limit at the guard,
                                  ``CH_GUARD_COUNT`` 11 as the model. PLAY0 equal to the init
                                  pass rule, 768 of 768 candidate nodes equal to the LUT
                                  generator. Jobs ended ERR_NOT_BETTER, ERR_NONE and
                                  ERR_NOT_BETTER.
``track_timeout``                 ERR_NOT_BETTER, ``CH_TIMEOUT_COUNT`` moved by 6, the job
                                  ended 153,864 clocks after the strobes stopped, live set kept
================================  =========================================================

The DAC output of the chain carries 10 to 12 invalid pairs at every start of
the playback (the break before the first playback pair), and none at the
return to traffic. ``identify_modes`` cannot see the latency of playback
pairs at the ports, because the playback index is read off the output
itself. Their latency is covered by the loop delay that the identification
tests find.

Coverage
--------

Every Verilator build of the test suite is compiled with ``--coverage-line``
and ``--coverage-user``, so every run of ``make test`` records the lines,
branches and cover points it reached. Each run writes its own data file into
``build/coverage/data/<scope>/<test>``, where the scope is ``macro`` or
``small`` for a run of that build's top-level or sequencer harness and
``unit`` for a unit testbench. A test empties its folder when it starts, and
a run that ends in ``$fatal`` (a failed check or the watchdog) writes no
data. ``make coverage`` runs no simulation. It merges the data of each scope
with ``verilator_coverage --write`` and reports it with
``scripts/coverage_report.py``, so ``make test`` must run before it. It fails
in any of these cases:

* a test of ``make test`` left no data newer than every file in ``rtl/`` (a
  test listed in ``dv/tests/known_failures.txt`` is only reported),
* a data file cannot be parsed, or a build has no data,
* a build reaches less than 90 % of its lines or of its branches,
* a cover point of a build was never hit,
* an exclusion has no reason or matches no point of the data.

The tests that simulate no RTL module (``model_selfcheck``, ``regs_header``,
``top_regs_table`` and ``track_gain_model``) are not expected to leave data.
The lines, branches and cover points that were missed are listed in
``build/coverage/<build>_missed.txt``.

Counting
~~~~~~~~

Verilator 5.052 gives each point a type (``t``, also the first part of the
``page`` field, ``v_line/<module>`` or ``v_branch/<module>``), a construct
(``o``) and the source lines it stands for (``S``). A small example gave the
kinds below.

================================  ==========  =================================
Construct                         Type        Construct field
================================  ==========  =================================
statement block                   line        ``block``
if, with or without else          branch      ``if``, ``else`` (a missing else
                                              has a point of its own)
if, else if, else in one block    line        ``elsif``, ``if``, ``else``, one
                                              point per arm
case item, default included       line        ``case``
conditional operator              branch      ``cond_then``, ``cond_else``
generate if, assertion            none
================================  ==========  =================================

A branch is a point whose construct is ``if``, ``else``, ``elsif``, ``case``,
``cond_then`` or ``cond_else``, whatever its type. A case statement without
a default item has no point for the missing default. A line is a source line
named by a point, and it is reached when any point that names it was hit.
Points are merged by file, line, column and construct, not by instance, so a
line of a module with several instances is reached when one instance
reached it.

The points of a build are those of its top-level harness, limited to the
files of ``rtl/ozk_dpd_<build>.f``, so testbench files are not counted. A
point counts as reached when a run of that build or any unit test reached
it. A unit test compiles its modules alone, at times with other parameters,
and its points that the build does not elaborate are ignored. Runs of the
other build do not count.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one line range per line, with the build
it applies to and its reason. Every line and branch point in the range is
left out of the count. Only code that cannot be reached by construction,
code that exists for assertions only, or a debug read path may be excluded.
A whole unit or code that is merely not tested yet is never excluded.

============  ==================================  ===============================================
Build         Lines                               Reason
============  ==================================  ===============================================
both          ``ozk_ram_sp.sv`` 34 to 74          constant functions that choose the macro tiling
both          ``ozk_peak_limiter.sv`` 34 to 42    constant function of the reciprocal square
                                                  root table
both          ``ozk_adder_tree.sv`` 19 to 27      constant functions of the row counts
Macro         ``ozk_solver_pkg.sv`` 129 to 135    constant function of the column offset table
Small-cell    ``ozk_adder_tree.sv`` 30, 31 and    the tree of one branch has two terms, which
              42 to 49                            form no carry-save group
============  ==================================  ===============================================

A constant function is evaluated only at elaboration, where Verilator still
places points in its body.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are covergroups in
``dv/tb/top/ozk_tb_coverage.svh``, compiled into both top-level harnesses.
Most are sampled from the APB transfers that the harness sees. The ILC law,
the halving count and the selection handshake are taken from signals inside
the block, because no port or register shows them.

=====================  ======================================  =================================================
Group                  Bins                                    Sampled from
=====================  ======================================  =================================================
``cg_job_end``         each job crossed with done, aborted     a ``JOB_STATUS`` read with ``BUSY`` clear
                       and failed (15 bins)
``cg_rollback``        IDENTIFY, TRACK, VERIFY                 a ``JOB_STATUS`` read with ``ERR_NOT_BETTER``
``cg_abort``           each phase from REF to RESTORE (SOLVE   an ABORT written while the last ``JOB_STATUS``
                       only in the Macro build)                read showed ``BUSY`` and that phase
``cg_error``           every logged error code, that is        a valid ``LOG_DATA`` read and the result of a
                       every code but 0, 14 and 15 (10 and     ``JOB_STATUS`` read
                       11 only in the Macro build)
``cg_capture_size``    L = 1 to 64, N = 1,024 to 8,192         an IDENTIFY written, with the ``ILC_CTRL`` value
                                                               last written
``cg_learning``        linear law, gain law, threshold         the ``ILC_CTRL.GAIN_LAW`` of an IDENTIFY written,
                       fallback, step halving, divergence      a sample below the amplitude threshold under the
                       abort                                   gain law (``ozk_ilc_law``), an increase of the
                                                               halving count (``ozk_ilc``), and an IDENTIFY
                                                               ending in ``ERR_DIVERGED``
``cg_swap``            flip at a strobe, flip on the strobe    ``o_ack`` and ``o_timeout_hit`` of each actuator,
                       timeout, change withdrawn               and an arm back to the live selection while a
                                                               change is pending
``cg_reject``          overrange, gap, blanking, slip          a ``CAP_REJECTS`` read with the field non-zero
``cg_limiter``         limiting in traffic and in playback     the over-limit compare of each peak limiter, with
                                                               the source of that pair
``cg_branch``          delay 0 and 15, lag 0 and 15            a ``CH_BRANCH_CFG`` write that is accepted
=====================  ======================================  =================================================

A bin that a build cannot reach by construction is left out of that build's
plan. The Small-cell build has no solver, so it never shows PHASE_SOLVE and
never raises ``ERR_CONDITION`` or ``ERR_NORM``. It keeps ``ERR_PIVOT``, which
its bin fitter raises when no node is filled, and PHASE_LUT, which it shows
for a few clocks after the fit.

Known misses
~~~~~~~~~~~~

``dv/coverage/known_misses.txt`` lists the cover points that no test hits
yet, and any line or branch figure of a build below the target. Each line
holds the build, the cover point name (as in ``<build>_missed.txt``) or
``lines`` or ``branches``, and the reason. ``make coverage`` prints a listed
miss as ``KNOWN-MISS`` and does not fail on it, fails on every miss that is
not listed, and reports a listed item that is now met as ``listed but hit``.
A listed name that is not a cover point of its build fails. Every entry is
also given in the known issues. The 90 % target itself is never listed away
by lowering it.

Results
~~~~~~~

The figures below come from ``make coverage`` on the data of the tests run
while coverage was added, not from a full ``make test``. They are therefore
lower bounds of what the suite reaches. The tests were the Small-cell
top-level tests except ``top_small_reset_random``, the Macro tests
``identify_abort_phases``, ``identify_align_sweep``, ``identify_clocks``,
``identify_diverge``, ``identify_gain``, ``identify_job_errors``,
``identify_lut_load_track``, ``identify_overrange``, ``identify_rollback``,
``identify_slip_half48``, ``identify_swap_strobe``, ``track_timeout``,
``top_bypass``, ``top_errors``, ``top_irq``, ``top_meet``,
``top_peak_limit``, ``top_regs`` and ``top_reset``, and the unit tests
``fp_unit``, ``bin_fit_unit`` and ``ilc_unit``.
The cover points that were not hit are listed in the known issues.

===========  ======================  ======================  ============
Build        Lines                   Branches                Cover points
===========  ======================  ======================  ============
Macro        96.3 % (6,618/6,874)    95.3 % (3,130/3,284)    75/85
Small-cell   89.7 % (5,489/6,116)    88.9 % (2,650/2,980)    40/81
===========  ======================  ======================  ============

Run time
~~~~~~~~

The instrumentation costs build and simulation time in every test. It was
measured on the Small-cell harness, built and run once with and once without
coverage at the same time on the same machine. The machine carried about
four times its core count in other work, so only processor times are
comparable, and wall-clock figures are not given. The figures with coverage
are from ``make test-small_identify`` and ``make test-identify_clocks``.

==========================================  ===============  ===============
Figure                                      Without          With coverage
==========================================  ===============  ===============
generated C++ of the Macro harness, lines   1,103,823        1,386,806
generated C++ of the Small-cell harness     324,615          425,978
Macro harness build, processor time         not measured     1,553 s
Small-cell harness build, processor time    335 s            422 s
``small_identify`` run, processor time      11.7 s           18.1 s
``identify_clocks`` run, processor time     not measured     142.8 s
==========================================  ===============  ===============

A harness build takes about 26 % more processor time and a top-level run
about 55 % more. ``make test`` took 950 s on 8 cores without coverage, of
which most is simulation, so a full ``make test`` with coverage is expected
to take 1,250 to 1,500 s. Collecting the data in the same runs still costs
less than a second pass of the suite. A Macro harness build was not timed
without coverage, because the comparison build could not finish on the
loaded machine in the time available.

Unit test targets wrap their simulator in ``timeout``. That wall-clock guard
only stops a simulator that hangs, because the testbench's own cycle
watchdog or fixed run length is the limit of each run. Every guard must
stay well above the processor time of its run with coverage, since the
loaded machine has given a run as little as a quarter of a core. The runs
below were measured with ``/usr/bin/time`` on such a machine.

===================================  ==========  ==============  ==============
Target                               Guard (s)   Processor (s)   Wall (s)
===================================  ==========  ==============  ==============
``test-seq_unit``                    900         110.6           399.0
``test-seq_noise``                   900         9.1             18.1
``test-seq_peak``                    900         14.6            28.4
``test-formal_sva``                  180         11.8            21.3
``test-correlator_unit`` (2 runs)    300, 300    2.8, 0.5        4.7, 0.9
``test-farrow_unit``                 120         2.0             2.0
``test-solver_unit``                 900         1.7             4.3
``test-ilc_unit``                    600         0.9             2.1
``test-bin_fit_unit``                120         0.3             0.8
``test-fp_unit``                     600         0.1             0.2
``test-lut_gen_unit`` (2 runs)       300, 300    0.0, 0.0        0.2, 0.1
===================================  ==========  ==============  ==============

The last full ``.ci/run``, in a fresh clone of c59fd54 on 8 cores with no
other runs on the machine, passed in 49.5 minutes (2,967 s), far above the
half-hour aim (see the known issues).

==========================  ==================================================
CI step                     Run time
==========================  ==================================================
``make lint``               27 s, with the Verible format check of every RTL
                            file
``make test``               2,419 s for 123 tests on 4 jobs, with coverage and
                            cold harness builds, 123 passed and 0 failed, with
                            ``observation_budget`` a listed known failure
``make elab``               65 s
``make coverage``           9 s on the data of that run. Macro 97.4 % of lines
                            and 97.1 % of branches, 85 of 85 cover points.
                            Small-cell 97.0 % and 97.3 %, 82 of 82.
``make formal``             181 s for its 8 proofs, in the background beside
                            ``make test``. Each proof is limited to 600 s.
``make mutants-eqy``        849 s for the proofs of M05 and M18 and their
                            controls, with two jobs in the background beside
                            ``make test``
``make mutants``            533 s for the 33 rows: 30 killed, M05 and M18
                            proved equivalent by the recorded proofs, M17
                            waived. Mutant runs are built without coverage.
==========================  ==================================================

CI time
-------

The specification asks CI to aim at half an hour. The two longest steps are
``make test``, whose top-level tests wait for the Macro and Small-cell
harness builds that it starts first, and ``make mutants``, which builds and
runs the test target of every row in its own copy of the repository.

Every simulation build compiles its generated C++ through ccache when ccache
is installed, with the cache in ``build/ccache``. Verilator concatenates the
generated files into a few compile units, so a one-line RTL change
recompiles the units whose C++ it changes, or every unit when it reaches a
model header. CI starts from a fresh clone with an empty cache, so there the
cache serves the mutant rows. In a working tree it also serves every
rebuild.

The figures below were taken on the shared 8-core machine at a load average
of 16 to 28, two to three times its core count. The wall times are therefore
longer than on an idle machine, and the processor times (user and system,
of the build and everything it started) are the figures to compare.

.. list-table:: Harness builds
   :header-rows: 1

   * - Build
     - Make target
     - Wall
     - Processor
   * - Macro harness, coverage on, empty cache
     - ``make JOBS=2 FIRST_JOBS=4 build/top_tb/macro/Vozk_tb_top`` with
       ``CCACHE_RECACHE=1``
     - 1,340 s
     - 1,721 s
   * - Macro harness after a one-line RTL change (``M26`` applied to a copy
       that shares the cache)
     - the same, without ``CCACHE_RECACHE``
     - 718 s
     - 779 s
   * - Register-test harness, coverage off, build and simulation
     - ``test-top_regs_only``, the unmutated run in ``make JOBS=4 mutants``
     - 201 s
     - 248 s

``FIRST_JOBS=4`` gives the harness the compile jobs that ``make test`` gives
it on 8 cores. ``make JOBS=4 mutants`` took 1,649 s of wall time and 3,495 s
of processor time for all 30 rows, starting from an empty cache. The table
gives the processor time of each unit as the runner prints it.

.. list-table:: Mutant runs (``make JOBS=4 mutants``)
   :header-rows: 1

   * - Unit
     - Rows
     - Test targets
     - Unmutated run
     - Rows, sum
     - Total
   * - regs
     - 3
     - ``test-top_regs_only``
     - 248 s
     - 498 s
     - 746 s
   * - seq
     - 2
     - ``test-seq_unit``
     - 297 s
     - 221 s
     - 518 s
   * - actuator
     - 6
     - ``test-actuator_bitexact``, ``test-actuator_taps``,
       ``test-actuator_swap``, ``test-actuator_limit``
     - 106 s
     - 353 s
     - 459 s
   * - observation
     - 4
     - ``test-observation_unit``, ``test-observation_align``
     - 363 s
     - 252 s
     - 615 s
   * - solver
     - 3
     - ``test-solver_unit``, ``test-fp_unit``
     - 140 s
     - 175 s
     - 315 s
   * - correlator
     - 3
     - ``test-correlator_unit``
     - 136 s
     - 113 s
     - 249 s
   * - ilc
     - 3
     - ``test-ilc_unit``
     - 82 s
     - 95 s
     - 177 s
   * - bank_mgr
     - 3
     - ``test-actuator_bank``
     - 83 s
     - 117 s
     - 200 s
   * - lut_gen
     - 2
     - ``test-lut_gen_unit``
     - 74 s
     - 30 s
     - 104 s
   * - bin_fit
     - 1
     - ``test-bin_fit_unit``
     - 75 s
     - 30 s
     - 105 s

Outside the register block a row costs 15 to 71 % of its unmutated run
(``M18``, whose mutated C++ is the same as the original, 10 %). The register
rows cost 53 and 57 % (``M26``, ``M25``) and 91 % (``M27``), because their
lines change C++ in most of the compile units of the harness.
