Ozark-DPD interface specification
=================================

Ozark-DPD is one synchronous block on a single 307.2 MHz clock (``i_clk``)
with one synchronous active-low reset (``i_rst_n``). Every sample stream moves
two samples per clock, called a pair, and lane 0 is the earlier sample. The
forward path of each chain is a fixed-latency pipeline without backpressure.
Adaptation works on one chain at a time, because the observation receiver and
the capture memory are shared.

Two builds are shipped from one source. Their parameters are given in the
package ``ozk_pkg``.

======================  =========  ==========
Parameter               Macro      Small-cell
======================  =========  ==========
chains                  4          2
LUT branches            12         1
ORx sample width        14         10
forward latency         28 clocks  28 clocks
======================  =========  ==========

Ports
-----

The top modules are ``ozk_dpd_macro`` and ``ozk_dpd_small``. Both wrap
``ozk_dpd``, whose parameters ``CHAINS``, ``BRANCHES`` and ``ORX_WIDTH`` select
the build. ``c`` below is a chain index.

==================  =====  ================================  ==================================================
Port                Dir    Width                             Description
==================  =====  ================================  ==================================================
i_clk               in     1                                 clock, 307.2 MHz
i_rst_n             in     1                                 synchronous reset, active low
i_tx_valid          in     CHAINS                            pair valid, per chain
i_tx_slot           in     CHAINS                            slot strobe, lane 0 of this pair starts a slot
i_tx_pair           in     CHAINS x 64                       chain input pair (``pair_t``)
o_dac_valid         out    CHAINS                            output pair valid
o_dac_pair          out    CHAINS x 64                       output pair to the DAC transport
i_orx_valid         in     1                                 observation pair valid
i_orx_pair          in     4 x ORX_WIDTH                     observation pair
i_orx_over          in     2                                 ADC overrange flag per lane, bit 0 is lane 0
o_orx_sel           out    2                                 chain routed to the observation receiver
i_psel              in     1                                 APB4 select
i_penable           in     1                                 APB4 enable
i_pwrite            in     1                                 APB4 write
i_paddr             in     16                                APB4 byte address
i_pwdata            in     32                                APB4 write data
i_pstrb             in     4                                 APB4 byte strobes
i_pprot             in     3                                 APB4 protection, ignored
o_prdata            out    32                                APB4 read data
o_pready            out    1                                 APB4 ready
o_pslverr           out    1                                 APB4 error
o_irq               out    1                                 interrupt, level, active high
==================  =====  ================================  ==================================================

A ``pair_t`` is 64 bits. Bits 31 to 0 hold lane 0 and bits 63 to 32 lane 1.
Within a lane the upper 16 bits are I and the lower 16 bits Q, both two's
complement with full scale 1.0 at 32768 (Q1.15). Chain ``c`` occupies bits
``64*c+63`` to ``64*c`` of ``i_tx_pair`` and ``o_dac_pair``.

``i_orx_pair`` holds, from the most significant bits down, lane 1 I, lane 1 Q,
lane 0 I and lane 0 Q, each ``ORX_WIDTH`` bits wide. In the Small-cell
build ``i_orx_pair`` is 40 bits wide and the 10-bit samples are taken as the
upper bits of the internal 14-bit sample, so full scale is the same in both
builds.

``i_orx_over`` is taken only in clocks with ``i_orx_valid`` high. The flags
of an invalid pair are ignored, so a gap in ``i_orx_valid`` counts as a gap
and never as an overrange.

Forward path
------------

A pair is presented on ``i_tx_pair`` with ``i_tx_valid`` every clock, valid or
not. The same pair leaves on ``o_dac_pair`` exactly ``ACT_LATENCY`` (28) clocks
later, with ``o_dac_valid`` equal to the ``i_tx_valid`` it entered with. The
latency does not depend on the selection (bypass, bank 0 or bank 1), on the
source (traffic or playback) or on swaps. ``o_dac_pair`` is zero whenever
``o_dac_valid`` is low. An invalid input pair is replaced by zeros before it
enters the tap line, so the memory branches see zeros for it.

Playback
~~~~~~~~

IDENTIFY and VERIFY play a stored signal through the actuator of their chain
``c`` from their first playback start (PHASE_SETTLE of IDENTIFY, the
baseline of VERIFY) until they return the chain to traffic in PHASE_RESTORE.
In that time the actuator of ``c`` takes its input from the playback, and
the pairs presented on ``i_tx_valid``, ``i_tx_slot`` and ``i_tx_pair`` of
``c`` are dropped. They never reach ``o_dac_pair`` and cannot strobe a swap.
The other chains are not affected. The playback pairs go through the
actuator with the same ``ACT_LATENCY`` as traffic, and the first pair of
every repetition of the signal (sample index 0) is the frame strobe.

The port pair presented in the clock of the playback start is the last one
taken. The playback then needs up to 16 clocks to fill its buffer, and the
actuator takes invalid pairs until its first pair arrives. So ``o_dac_valid``
of ``c`` is low, and ``o_dac_pair`` zero, for up to 15 consecutive pairs
right after the last traffic pair leaves. The same gap follows the restart
of the playback that IDENTIFY makes when it moves from the iterations to the
baseline. Apart from these gaps ``o_dac_valid`` is high on every clock of the
playback, also across the move to the other PLAY buffer after an update pass.

An unwind stops the playback on its first clock and restarts it for the flip
back once a running read stream, delay estimate, solve or LUT build has
ended. ``o_dac_valid`` of the chain stays low from the stop until up to 15
pairs after the restart.

When the job stops the playback, the port pair presented in the clock after
the stop is the first traffic pair taken again, with no invalid pair in
between. At the DAC the last playback pair is followed directly by that
pair.

Actuator arithmetic
-------------------

The actuator is specified bit-exactly below. All quantities are integers.
``>>`` is an arithmetic shift right (floor), ``sat16`` clamps to
[-32768, 32767], and ``trunc`` rounds toward zero.

Magnitude
~~~~~~~~~

Each lane's magnitude comes from a vectoring CORDIC with 13 iterations and 3
guard bits.

#. ``X = |I| << 3`` and ``Y = |Q| << 3``.
#. For iteration ``i`` from 0 to 12: if ``Y >= 0`` then
   ``X' = X + (Y >> i)`` and ``Y' = Y - (X >> i)``, else
   ``X' = X - (Y >> i)`` and ``Y' = Y + (X >> i)``. Both updates use the
   values from before the iteration.
#. ``mag = min(65535, (X * 39797) >> 19)``.

``mag`` has the LSB of a sample, so full scale is 32768.

Tap line
~~~~~~~~

Samples are numbered across lanes, ``n = 2p`` for lane 0 of pair ``p`` and
``n = 2p + 1`` for lane 1. Each chain keeps the last 16 samples of ``x`` and
of ``mag``. Branch ``k`` has a delay ``m_k`` and a lag ``g_k`` with
``m_k + g_k <= 15``. Its input sample is ``x(n - m_k)`` and its LUT address
sample is ``mag(n - m_k - g_k)``. The history is zero after reset.

LUT interpolation
~~~~~~~~~~~~~~~~~

Each branch has 64 complex nodes per bank. A node holds ``I`` and ``Q`` as
signed 16-bit Q3.13 values (1.0 is 8192). Node ``i`` sits at amplitude
``i/64`` of full scale, that is at ``mag = 512 i``.

* ``idx = mag >> 9`` and ``f = mag & 511``.
* If ``idx >= 63``: ``L = node[63]``.
* Otherwise, per component: ``L = a + (((b - a) * f) >> 9)`` with
  ``a = node[idx]`` and ``b = node[idx + 1]``.

Branch product and sum
~~~~~~~~~~~~~~~~~~~~~~

Branch ``k`` gives ``P_I = x_I L_I - x_Q L_Q`` and
``P_Q = x_I L_Q + x_Q L_I`` at full precision. The branch products of every
branch of the build are summed exactly (``S``), and the DPD output is
``y = sat16((S + 4096) >> 13)`` per component. A branch whose 64 nodes are
zero contributes nothing, and the Small-cell build has branch 0 only.

In bypass, ``y = x(n)``.

Peak limiter
~~~~~~~~~~~~

The limit ``LIM`` is the chain's ``PEAK_LIMIT`` register, a magnitude with the
LSB of a sample. ``LIM`` is the register value in the clock 20 clocks after the pair was
presented at ``i_tx_pair``, and it travels with the pair. Per sample:

#. ``P = y_I^2 + y_Q^2``.
#. If ``P <= LIM^2`` the sample passes unchanged.
#. Otherwise ``e = floor(clz32(P) / 2)`` where ``clz32`` counts leading zeros
   of ``P`` as a 32-bit number, ``Pn = P << 2e`` and ``j = Pn >> 24``
   (64 to 255). ``R = RSQ[j] = floor(2^20 / sqrt(j + 1))``, the reciprocal
   square root at the top of the bin, so it never exceeds the true value.
#. ``s = (LIM * R << e) >> 16``, at most 65535.
#. ``z = trunc(y * s / 65536)`` per component.

The guard stage follows. It uses ``LIMg``, the register value in the clock 25
clocks after the pair was presented at ``i_tx_pair``. If ``z_I^2 + z_Q^2 > LIMg^2`` both components are
clamped to ``[-Q, Q]`` with ``Q = (LIMg * 46340) >> 16``, and the chain's
guard counter is incremented once for the pair if the pair is valid. With the limit steady the
guard never fires, because ``s`` is rounded down throughout. A limit lowered
in mid-traffic makes it fire for the pairs already past the limiter input.

The invariant is therefore that no output sample has a magnitude above the
limit the register held when its pair passed the guard stage. A register
write takes effect at the guard stage on the clock after the APB access
completes, and at the limiter input on the same clock.

Selection and swaps
-------------------

Each pair is tagged at the input stage with its selection: bypass, bank 0 or
bank 1. All LUT reads of the pair, for both lanes and all branches, use that
tag, and the bypass path is chosen by the same tag. No output pair therefore
mixes two banks or a bank with bypass.

A change of selection is armed by the bank manager. The frame strobe is
``i_tx_slot`` of a valid pair in traffic, and the first pair of a repetition
in playback. The tag changes on the first frame strobe presented in a clock
after the clock on which the arm was raised. That pair is the first with the
new selection. An arm raised on the same clock as a strobe therefore takes
effect at the following strobe.

A ``CH_CTRL.DPD_EN`` write that completes in clock ``t`` (the access clock
with ``PREADY`` high) and is not held raises the arm in clock ``t + 1``. The
first pair that can carry the new selection is therefore the first valid
pair with ``i_tx_slot`` presented in clock ``t + 2`` or later, and a strobe
presented up to clock ``t + 1`` leaves the chain as it was. A held enable or
disable is armed on the clock after the bank manager applies it. A write
that asks for the selection the chain already has raises no arm. An arm raised while a change
is pending replaces the pending selection, and its timeout counts from the
new arm.

If no strobe arrives within ``STROBE_TIMEOUT`` clocks of the arm, the change
is applied to the next pair, valid or not, and the chain's timeout counter
is incremented. A ``STROBE_TIMEOUT`` of zero disables the timeout.

Shadow writes go only to a bank that no pair in flight uses. A write is
refused while a change is armed, while a trial runs, and for
``ACT_LATENCY + 4`` clocks after a flip.

Register interface
------------------

The APB4 port reaches the registers and the memory windows listed in the
register description, which also gives the wait states of every access, the
effect of ``PSTRB``, the writes that are refused with ``PSLVERR`` and their
error codes, and the outcome of requests that meet on one register or store.
A register answers without wait states, and a window access completes within
the bound given there. A transfer to an unmapped address answers ``PSLVERR``. A
refused write changes nothing and is logged in the error log.

``o_irq`` is a level output, high while a bit of ``IRQ_STATUS`` is set and
enabled in ``IRQ_ENABLE``. Its four sources are the end of a job without
error, the end of a job with an error, an NMSE alarm of MONITOR and an
overflow of the error log.

Jobs
----

Adaptation runs as jobs of the sequencer, one at a time, each on one chain.
A job is started by a write of ``JOB_CMD`` and ends with ``JOB_STATUS.BUSY``
low and ``IRQ_STATUS.JOB_DONE`` or ``IRQ_STATUS.JOB_ERROR`` set. The job
codes, phases and results are listed in the register description. Every
job that ends leaves its chain in traffic with its live set, and the
pairs of any selection the job armed have left the actuator (the
``ACT_LATENCY + 4`` clock drain is over) before ``JOB_STATUS.BUSY`` falls.

A job that captures its own REF (REF_CAPTURE, and IDENTIFY or VERIFY
without ``JOB_CMD.USE_REF``) takes N/2 consecutive pairs of the chain
input, starting at the first valid pair after the capture starts. With
``JOB_CMD.SLOT_START`` set it starts at the first valid pair with
``i_tx_slot`` high instead, and that pair's lane 0 is REF sample 0.

Both builds run the same jobs with the same steps, checks and results. In the
Small-cell build the fit of IDENTIFY and TRACK is made by the bin fitter in
place of the correlator, solver and LUT generator, and the phases shown
while it runs are given in the sequencer description. ``SOLVER_*`` other
than ``TRACK_MU`` and the coefficient map have no effect there. Every bank
holds an AM/AM slope table as part of its set. The fit of IDENTIFY writes the
table into the shadow bank with the candidate LUT, TRACK copies the live
bank's table into the shadow bank, and software can load a table through the
slope window under the rules of the shadow LUT. The table becomes live with
its set on commit and stays with the rejected set on rollback. TRACK needs a
complete table in the live bank (``CH_STATUS.SLOPE_VALID0`` or
``SLOPE_VALID1``) and otherwise ends with ``ERR_NO_COMMITTED`` in PHASE_IDLE,
so a set loaded over APB with its slope table and committed by VERIFY can be
tracked. The TRACK update leaves out samples below ``TRACK_AMP_THRESHOLD``,
which has no effect in the Macro build. Unlike a solve or LUT build, the bin
fitter is stopped by an ABORT or a failure at once and is idle within 60
clocks.

Abort
~~~~~

A write of ``JOB_CMD`` with ``JOB`` = 7 (ABORT) while a job runs stops it.
The running capture, update or NMSE pass, correlator pass and playback are
stopped at once, a trial that has not flipped is withdrawn and one that has
flipped is rolled back, and the job ends with ``RESULT`` =
``ERR_ABORTED``, one log entry and ``JOB_ERROR``. Three things are not
stopped and are waited for: the read stream of a stopped pass, a delay
estimate, and a solve or LUT build. No slot strobe is waited for.

The time ``T`` is counted in rising clock edges, from the edge that completes
the APB access phase of the ABORT write to the first edge at which ``o_irq``
is sampled high (with ``IRQ_ENABLE.JOB_ERROR`` set). ``JOB_STATUS.BUSY``
reads 0 from one clock before that edge. In every phase of every job

``T <= 256 + W``

with ``W`` taken from the table below and the register values latched at
the start of the job. ``N = 2^ILC_CTRL.LOG2_N`` and ``LAGS`` is
``CAP_SEARCH_WINDOW.LAGS``.

=========================================  ==========================================  =========================================
Phase at the ABORT (``JOB_STATUS.PHASE``)  Job                                         W (clocks)
=========================================  ==========================================  =========================================
REF, SETTLE, CAPTURE, TRIAL, DECIDE        all                                         0
INIT, UPDATE, VERIFY                       all                                         N/2
ALIGN                                      IDENTIFY                                    5,000 ceil((LAGS + 2)/16) + 2N + 4,000
FIT, SOLVE, LUT                            IDENTIFY, TRACK                             35,000
BASELINE                                   IDENTIFY                                    35,000
BASELINE                                   VERIFY                                      N/2
RESTORE                                    IDENTIFY, VERIFY                            N/2
RESTORE                                    REF_CAPTURE, MONITOR, TRACK                 0
=========================================  ==========================================  =========================================

``N/2`` is the rest of the read stream of a stopped pass, or in RESTORE the
wait for the next repetition start of the playback. The ALIGN term bounds
the rest of the delay search (``ceil((LAGS + 2)/16)`` passes of at most
5,000 clocks each when the background slot is shared), the three refinement
passes over the whole capture and the gain pass. The 35,000 clocks are the limit the solver and the LUT
generator must meet together, because a solve or build that has started
always finishes.

The bound has no term for slot strobes or ``STROBE_TIMEOUT``, in TRACK as
in every other job. A candidate that is armed at the actuator and has not
been applied is withdrawn there, so the selection does not change and no
pair has used the candidate. A candidate that has been applied, and a
rollback that still waits for its strobe, is flipped back by an arm that
applies in the next clock without a strobe, so the live set may return part
way through a slot. This is safe because the selection is attached to each
pair at the actuator input stage, so no pair mixes the two banks. If the
strobe that applies the candidate falls in the clock in which the withdraw
reaches the actuator, the candidate stands and this rollback follows at
once. The return from bypass of IDENTIFY and VERIFY still waits for the
next repetition start of their playback, which the ``W`` of RESTORE covers.
After the job the candidate bank stays loaded and is released by the job.
It was never committed, so an enable cannot select it and it goes live only
through a new trial.

In DECIDE and RESTORE the decision may already have been carried out. An
ABORT that arrives after the commit or rollback request ends the job with
``ERR_ABORTED`` while the commit or rollback stands, and one that arrives in
RESTORE lets the job end with its own result (``ERR_NONE`` or
``ERR_NOT_BETTER``). In both cases a rollback that still waits for its strobe
is applied at once. ``CH_STATUS`` shows which set is live. Both end within
the same bound. An ABORT written while no job runs has no effect. An ABORT
written on the clock an automatic visit starts cancels the visit without an
interrupt.

APB writes into the shadow LUTs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shadow LUT and theta windows write the chain's shadow bank (``CH_STATUS.SHADOW``)
through the bank manager. Each bank has an owner: none, APB (a load that
no job has used yet) or job. A write is accepted or refused as follows,
and a refused write answers ``PSLVERR``, changes nothing and is logged.

=====================================================  ==============================================
Situation of the chain                                 Outcome of a shadow write
=====================================================  ==============================================
no job runs, no enable or disable armed                Accepted, the bank becomes loaded and owned
                                                       by APB. Further writes are accepted.
no job runs, an enable or disable armed or draining    Refused, ``ERR_REFUSED_WRITE``
a job owns the chain and has claimed or adopted the    Refused, ``ERR_OWNED_STORE``
shadow bank (IDENTIFY, TRACK, VERIFY), until the job
releases it at its end
a job owns the chain and has not claimed it yet, or    Accepted when the shadow window is open,
does not claim (REF_CAPTURE, MONITOR)                  otherwise ``ERR_REFUSED_WRITE``
a job runs on another chain                            Accepted as for no job
=====================================================  ==============================================

A job never writes a bank that holds an APB load. The claim of IDENTIFY and
TRACK is refused while the shadow bank is owned by APB, and the job ends
with ``ERR_OWNED_STORE`` in its first phase and leaves the load as it was.
An automatic visit skips a chain whose shadow bank holds an APB load. Only
VERIFY adopts a load, and ``CH_CTRL.DISCARD`` drops it. When a claim and an
accepted APB write to the same chain fall on one clock, the write wins and
the claim is refused. Because a job ends only after its last flip has
drained, a shadow write issued after the job's interrupt is accepted unless
software itself has armed an enable or disable since.

An accepted LUT write is registered in the bank manager and reaches the LUT
storage one clock later. Counted from the clock that holds the access phase
of the write (clock ``t``), the entry is stored at the edge that ends clock
``t + 1``, and every LUT window read whose access phase starts in clock
``t + 2`` or later returns the new value. Clock ``t + 2`` is the earliest
access phase of the next APB transfer, so a read right after the write needs
no wait. The bank manager raises no arm in clock ``t + 1``, and a flip takes
effect one clock after its arm at the earliest, so the first pair that can be
tagged with the written bank enters the chain in clock ``t + 4``. In practice
a written shadow bank is used only after a trial or an enable has flipped it
live.

=================================================  ================
Event after the APB write (access phase in ``t``)  Clock
=================================================  ================
entry stored in the shadow LUT                     end of ``t + 1``
first access phase of a read that returns it       ``t + 2``
first pair that can be tagged with the bank        ``t + 4``
=================================================  ================

In the Small-cell build the slope window writes the slope table of the
shadow bank under the same rules. A slope write does not by itself make the
bank an APB load, so IDENTIFY or TRACK can still claim a bank that has seen
only slope writes and replace its table. Software should therefore write at
least one LUT node before or among the slope writes of a load.

Reset
-----

There is one clock domain, so one reset covers the whole block. The reset is
synchronous. ``o_pready`` and every ``o_dac_valid`` are low, and every
``o_dac_pair`` is zero, in every clock in which ``i_rst_n`` is low. The DAC
outputs are gated by ``i_rst_n`` directly for this, so there is a
combinational path from ``i_rst_n`` to them. After reset ``o_dac_valid``
stays low until the first valid pair that entered after reset reaches the
output. The chain and ORx inputs are ignored in every clock in which
``i_rst_n`` is low. After reset every chain is in bypass with
both banks empty, REF is marked empty, per-chain alignment is unknown, the
sequencer is idle and the error log is empty. In the Small-cell build the
slope table of every bank is marked invalid. Control state is reset. LUT,
RAM and datapath contents are not, and nothing reads them before they are
written. The tap line history is reset to zero, so the first output pairs
after reset are exact.

The first APB access after reset may start on the first clock on which
``i_rst_n`` is high.
