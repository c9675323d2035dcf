ILC engine
==========

The ILC engine (``ozk_ilc``) plays the training signal into the actuator
inputs and runs the learning passes of the iterative learning control method
of "Iterative Learning Control for RF Power Amplifier Linearization"
(sections III-C and III-D). It holds no sample memory of its own. Signals
live in the capture memory, where the engine reads REF and the two PLAY
buffers through the playback client port and writes PLAY through the pass
write port. Observations arrive aligned and normalized on the conditioned
read stream of the observation unit.

The engine has two parts that are started independently by the sequencer.
The playback (``ozk_ilc_playback``) reads one signal cyclically and sends it
to every actuator input at one pair per clock. The pass unit
(``ozk_ilc_pass``) starts the conditioned read stream, applies the learning
law to every pair, writes the result into a PLAY buffer and reports the error
and reference norms. The two meet only at the end of an update pass, when the
playback is told to move to the buffer just written.

Number formats
--------------

===========================  ======  ========================================
Quantity                     Format  Note
===========================  ======  ========================================
REF sample (yd) in memory    Q1.15   full scale 1.0 is 32768
PLAY sample (u) in memory    Q2.16   full scale 1.0 is 65536
yd, u, y_norm in passes      Q2.16   from the read stream, yd = 2 x REF
error e = yd - y_norm        Q2.16   saturated to +-131071 per component
gamma, beta, init gain       Q3.13   unsigned, 1.0 is 8192
rho                          Q4.12   unsigned, 1.0 is 4096
Jmin, Jmax                   Q4.12   unsigned, 1.0 is 4096
amp_threshold, pa_max        Q1.15   magnitudes with the LSB of a sample
error and reference norms    FP32    sum of squared magnitudes, full scale 1.0
===========================  ======  ========================================

Playback
--------

A start pulse (``i_play_start``) names the source (``CAP_MEM_REF``,
``CAP_MEM_PLAY0`` or ``CAP_MEM_PLAY1``) and log2 of the signal length N. The
playback reads the source word by word from address 0 and wraps after N/8
words. It requests each word ahead of use and keeps up to 4 words in its own
buffer, so the one grant per 4 clocks that the capture memory gives a
streaming client exactly matches the output rate. Output starts when 2 words
are buffered, within 16 clocks of the start, and never pauses afterwards.
``o_play.valid`` is then high on every clock until ``i_play_stop``.

``o_play_index`` is the sample index of lane 0 of the pair on ``o_play``. It
steps by 2 each clock and wraps from N-2 to 0. ``o_play.first`` is high on
the pair with index 0, which starts every repetition. ``o_play_new`` pulses
with the first pair of a newly started signal and with the first pair taken
from a new buffer. ``o_play_buffer`` names the memory that the pair on
``o_play`` came from.

REF samples are sent unchanged. PLAY samples are converted to Q1.15 by
``sat16((u + 1) >>> 1)``, which rounds half up.

When an update pass completes, the playback moves from the PLAY buffer it
plays to the buffer the pass wrote, provided it was playing the pass's source
buffer. Reads from the new buffer start at the next word address. The words
already fetched from the old buffer are played first, so the switch appears
at the output on a word boundary, within 24 clocks of ``o_pass_done``, and
the index continues without a break. A failed pass, an init, NMSE or tracking
pass never moves the playback.

A start while the playback runs restarts it at index 0 after a break of a few
clocks. A stop takes effect on the next clock. A read request that is waiting
for its grant is still held until granted, as the memory protocol requires,
and its data is discarded.

Passes
------

A pass is started by ``i_pass_start`` with its kind, iteration number, source
and destination buffers, N, L and capture mode. These and the unit
configuration (``i_cfg``, ``i_align``) are latched on the start clock, and
``i_pass_start`` is ignored while ``o_pass_busy`` is high. Two clocks later
the pass pulses ``o_cond_start``, unless it waits for the automatic step. The
source buffer, N, L and mode stay on the ``o_cond_*`` outputs for the whole
pass. The read stream must start on a word boundary and deliver consecutive
indices at one pair per clock. A lane whose ``use_sample`` bit is low is left
out of both norms, and its error is taken as zero.

===========  ==================================  ======  ====
Kind         Written into the destination        Norms   Clip
===========  ==================================  ======  ====
init         u1 = init_gain * yd                 yes     yes
update       u(k+1) from the selected law        yes     yes
nmse         nothing                             yes     no
track        gamma * e                           yes     no
===========  ==================================  ======  ====

The init pass uses only ``ref_pair``, so both of its norms are the norm of
yd. The update pass takes u(k) from ``play_pair`` and y_norm from
``obs_pair``. Words are written in address order, one word per 4 pairs, and
``o_pass_done`` follows the grant of the last word.

The linear law computes ``u + gamma * e`` and rounds exactly as follows, per
component:

* ``d = sat19((step * e + 4096) >>> 13)``
* ``u' = sat18(u + d)`` for update, and for init with u = 0, e = yd and the
  init gain as step
* ``w = sat18((gamma * e + 4096) >>> 13)`` for the tracking pass

The gain law computes ``u + beta * e * u / y_norm``. The ratio
``u / y_norm`` is formed as ``u * conj(y_norm) / |y_norm|^2``, with the
reciprocal of the normalized ``|y_norm|^2`` taken from a 256-entry seed table
and one Newton step (about 16 significant bits). The ratio saturates at
+-8 per component (Q4.14), and ``e * u / y_norm`` saturates at +-2 per
component before it is multiplied by beta. Where ``|y_norm|^2 < 4 *
amp_threshold^2`` in Q2.16 units, or ``y_norm`` is zero, the linear law with
gamma is used instead. The step gamma is ``align_t.step`` of the chain, or
the automatic step described below, and beta is ``ilc_cfg_t.beta``.

Clip
~~~~

Init and update results are clipped in magnitude with their phase kept. The
limit in Q2.16 is ``LIM = 2 * pa_max - 2``. One LSB of Q1.15 is held back
because the playback rounding can add up to 0.71 of that LSB to a magnitude.
A sample with ``|u|^2 > LIM^2`` is scaled by the method of the actuator peak
limiter, applied to the 36-bit power.

#. ``e = floor(clz36(P) / 2)`` and ``j = (P << 2e) >> 28`` (64 to 255).
#. ``R = floor(2^20 / sqrt(j + 1))``.
#. ``s = min(65535, (LIM * R << e) >> 18)``.
#. ``z = trunc(u * s / 65536)`` per component.

The clipped magnitude never exceeds LIM and lies at most 0.8 % below it.

Norms
~~~~~

Each norm is accumulated as the integer sum of ``(xI^2 >> 2) + (xQ^2 >> 2)``
over the used samples, with x in Q2.16, in a 46-bit accumulator, and its
value is that sum times 2^-30. ``o_err_norm`` and ``o_ref_norm`` hold it in
FP32, truncated to 24 significant bits, from the end of a pass until the end
of the next one. NMSE is their ratio.

Divergence
~~~~~~~~~~

Every update pass applies two checks, the step bound and the error check, and
a pass that fails either has diverged. The linear law converges for a step
with ``gamma * Jmax / init_gain`` below 2, where Jmax is the largest
normalized loop gain of ``CH_LOOP_GAIN`` and the init gain scales the loop
gain because c is measured on u(1) = init_gain * yd.

The step bound compares exact integers. With the linear law and a nonzero
Jmax, the step has exceeded the bound when

``step * jmax > init_gain << 13``

with ``step`` the gamma of the pass (Q3.13), ``jmax`` in Q4.12 and
``init_gain`` in Q3.13. The pass takes Jmax from ``i_loop_jmax``, the
``CH_LOOP_GAIN.JMAX`` field of the job's chain, on its start clock. The
alignment estimate of an identification writes that field before the first
update pass, and with ``ILC_CTRL.ALIGN_FIXED`` set the field holds what the
last estimate of the chain measured. A zero field (never measured) and the
gain law leave the bound out. The bound applies from iteration 1.

The error check keeps a reference norm R. An update pass with iteration 1
starts a new identification. Its start clears the halvings. It runs no error
check and sets R to twice its own error norm E(1), in a rerun as well. From
iteration 2 on, an update pass whose error norm E(k) exceeds ``rho * R`` has
diverged. The comparison uses the two FP32 values and the exact product with
rho, and equality is not divergence. A pass of iteration 2 that has not
diverged sets R to E(2), and a later one sets R to the smaller of R and E(k).
R is thus the smallest error norm since iteration 2 or the last halving. E(1)
is doubled because u(1) does not yet carry the ORx noise that the step feeds
into every later u(k). When the distortion of the PA is below the averaged
noise, a stable loop raises E(2) to ``(1 + (gamma * J)^2) * E(1)``, which
stays below 4 E(1) for ``gamma * J`` up to 1.7.

Both checks are decided at the end of a run, once it has streamed and written
u(k+1). On the first detection in an identification, gamma and beta are both
halved (their words shifted right by one bit), R is set to the E(k) of the
detecting pass (2 E(1) in iteration 1), and the pass is run again from the
intact u(k), so the halved step is the one that writes u(k+1). The
rerun meets the same E(k), which passes the error check for any rho of 1.0 or
more, and it applies the step bound again to the halved step. The halved steps
stay in force for the rest of the identification. A second detection ends the
pass with ``o_pass_fail`` and ``ERR_DIVERGED``, and the playback stays on
u(k). A step above twice the bound is thus halved and then ends the
identification in the same iteration. After an abort has cleared R, the next
update pass runs no error check. It sets R to 2 E(1) in iteration 1 and to
E(k) in a later iteration.

The reset value of rho is 2.0, so a growing error is flagged at the latest
in the iteration in which its norm has doubled over the smallest norm since
iteration 2. Once the error has settled at the ORx noise floor, its norm is
about ``2 * sigma^2 / (2 - gamma * J)`` per sample, where sigma^2 is the
averaged noise power in the error, and E(2) already holds at least
``(1 + (gamma * J)^2) * sigma^2``. The settled norm therefore stays below
``2 * E(2)`` for ``gamma * J`` up to about 1.75 at any SNR, L and N. A stable
step with a larger ``gamma * J`` whose loop starts below the noise can be
halved once, and it converges after the halving. The step bound is exact
only where ``CH_LOOP_GAIN`` and the init gain are those of the alignment in
use. Without a measured Jmax, a step with ``gamma * J`` between 2 and about
2.2 grows the norm so slowly that only the error check can flag it, once the
norm has doubled.

``o_step_used`` reports the step that the last update or tracking pass
applied, beta for the gain law and gamma otherwise. It changes when such a
pass ends with done or with a divergence failure. ``o_halvings`` counts the
halvings of the current identification. ``o_pass_err`` keeps the reason of
the last failure.

Automatic step
~~~~~~~~~~~~~~

When ``ilc_cfg_t.auto_step`` is set, an update pass takes gamma from
``ozk_ilc_step`` instead of ``align_t.step``. The observation unit measures
the smallest and largest normalized gain (Jmin and Jmax) during the gain
estimate of the first capture of an identification, before the first update
pass. It gives them on ``i_jmin`` and ``i_jmax`` in unsigned Q4.12
(``loop_gain_t``) with a one-clock ``i_gain_extremes_valid``. Because the
gains are measured on u(1) = init_gain * yd, the loop gains are Jmin and Jmax
over the init gain, and the step that centres the loop is
``2 * init_gain / (Jmin + Jmax)``. The sequential divider forms it from the
init gain of ``i_cfg`` on the ``i_gain_extremes_valid`` clock as

``gamma = min(65535, floor((init_gain << 13) / (Jmin + Jmax)))``

in Q3.13, with the init gain in Q3.13 and the sum in Q4.12, so the step is
rounded down. It therefore never exceeds the step bound of the same Jmax. A
sum at or below ``init_gain / 8`` (Jmin + Jmax at or below a quarter of the
init gain) saturates to 65535, and so does a zero sum. A zero init gain gives
a step of 0. The result is placed on ``o_auto_step`` with a one-clock
``o_auto_step_valid`` exactly 32 clocks after the ``i_gain_extremes_valid``
clock, and it holds until the next result. The sequencer can store it into
the chain's ``align_t.step`` so that tracking uses it later. A new pair that
arrives while a division runs is divided next, and only its result is
published.

The engine uses the result from its ``o_auto_step_valid`` until the next init
pass start, abort or reset. An update pass that starts while a division runs
waits for it before ``o_cond_start``, by at most 32 clocks. If no result is in
force, the pass uses ``align_t.step``. The automatic step is halved on a
divergence like a programmed one and is reported on ``o_step_used``. A
tracking pass always uses ``align_t.step``.

Abort
-----

A one-clock pulse on ``i_abort`` stops the playback and any pass, whatever
its state. The stopped pass raises neither ``o_pass_done`` nor
``o_pass_fail``, moves no playback buffer, and leaves the norms,
``o_step_used`` and ``o_pass_err`` unchanged. The abort also clears the
halvings and the reference norm R, so the next update pass runs no
divergence check, and it drops a division of the automatic step in progress.
An abort wins over a start on the same clock.

The bounds below count clocks after the clock on which ``i_abort`` is high.

============================================  ======
Event                                         Clocks
============================================  ======
``o_play.valid`` and ``o_play_active`` low    1
playback read request withdrawn               4
``o_pass_busy`` low                           4
============================================  ======

A playback start is accepted on the first clock after the abort, and a pass
start on the first clock with ``o_pass_busy`` low. Capture memory requests
end as follows:

* A playback read request that waits for its grant is held until granted, as
  the memory protocol requires, and its data is dropped. Read data already on
  its way is dropped too.
* A pass write request that waits for its grant is held until granted, so the
  word is written whole. This wait is the only reason ``o_pass_busy`` can stay
  high for more than 1 clock. The word queued behind it and a partly assembled
  word are dropped.
* The destination PLAY buffer is left holding some words of u(k+1) among older
  ones. No other buffer is written.

The conditioned read stream has no stop input. The engine ignores stream
pairs while it is idle, so the stream of a stopped pass may run out. Because
the pairs carry no pass tag, the next pass must not be started before that
stream has ended (``o_cond_busy`` of the observation unit low).

Stream watchdog
~~~~~~~~~~~~~~~

A pass counts the clocks without a stream pair from ``o_cond_start`` until
its last pair has arrived. After 256 such clocks it stops as an abort would and
ends with ``o_pass_fail`` and ``ERR_CAP_WATCHDOG``, keeping its halvings.
When no pair arrives at all, ``o_pass_fail`` is high 257 clocks after the
``o_cond_start`` clock, and a write that is still waiting can delay it by up
to 4 clocks more. The stream normally starts 54 clocks after ``o_cond_start``
and never pauses, so the watchdog only ends a pass whose stream has failed.

Ports
-----

=====================  ===  =============  ==========================================
Port                   Dir  Type           Description
=====================  ===  =============  ==========================================
i_clk                  in   1              clock
i_rst_n                in   1              synchronous reset, active low
i_abort                in   1              stop the playback and any pass, one clock
i_play_start           in   1              start playback
i_play_source          in   cap_mem_e      REF, PLAY0 or PLAY1
i_play_log2_n          in   4              log2 N, 10 to 13
i_play_stop            in   1              stop playback
o_play                 out  play_stream_t  pair to every actuator input
o_play_index           out  13             sample index of lane 0 of ``o_play``
o_play_new             out  1              first pair of a new signal or buffer
o_play_active          out  1              playback started and not stopped
o_play_buffer          out  cap_mem_e      memory of the pair on ``o_play``
o_cap_play_req         out  cap_req_t      capture memory, playback client, slot 0
i_cap_play_rsp         in   cap_rsp_t      capture memory, playback client
o_cap_pass_req         out  cap_req_t      capture memory, pass write client, slot 2
i_cap_pass_rsp         in   cap_rsp_t      capture memory, pass write client
o_cond_start           out  1              start the conditioned read stream
o_cond_play_buffer     out  cap_mem_e      PLAY buffer read as ``play_pair``
o_cond_log2_n          out  4              log2 N of the stream
o_cond_mode            out  cap_mode_e     capture mode of the stream
o_cond_log2_l          out  3              log2 L of the stream
i_cond                 in   cond_stream_t  conditioned read stream
i_pass_start           in   1              start a pass
i_pass_kind            in   ilc_pass_e     init, update, nmse or track
i_pass_iteration       in   4              iteration k, 1 starts an identification
i_pass_src             in   cap_mem_e      PLAY buffer holding u(k)
i_pass_dst             in   cap_mem_e      PLAY buffer written
i_pass_log2_n          in   4              log2 N
i_pass_log2_l          in   3              log2 L, passed to the stream
i_pass_mode            in   cap_mode_e     capture mode, passed to the stream
i_cfg                  in   ilc_cfg_t      law, beta, rho, init gain, threshold, PA max
i_align                in   align_t        chain alignment, ``step`` is gamma
o_pass_busy            out  1              pass running
o_pass_done            out  1              pulse, pass completed
o_pass_fail            out  1              pulse, pass failed
o_pass_err             out  err_e          reason of the last failure
o_err_norm             out  fp32_t         error norm of the last pass
o_ref_norm             out  fp32_t         reference norm of the last pass
o_step_used            out  16             step of the last update or tracking pass
o_halvings             out  2              halvings in this identification
i_gain_extremes_valid  in   1              Jmin and Jmax valid, one clock
i_jmin                 in   loop_gain_t    smallest normalized gain, Q4.12
i_jmax                 in   loop_gain_t    largest normalized gain, Q4.12
i_loop_jmax            in   loop_gain_t    ``CH_LOOP_GAIN.JMAX`` of the job's chain, Q4.12
o_auto_step            out  16             automatic gamma, Q3.13
o_auto_step_valid      out  1              pulse, new ``o_auto_step``
=====================  ===  =============  ==========================================

Microarchitecture
-----------------

Every pipeline stage holds at most one multiply of up to 18 by 18 bits, or
two chained adds of up to 32 bits, or one add with a 2:1 mux. The norm
accumulators add a 32-bit low word per clock and carry into the high word one
clock later. The constant tables are generated by
``scripts/gen_ilc_tables.py``.

=====================  =========================================  =======
Module                 Function                                   Clocks
=====================  =========================================  =======
ozk_ilc_playback       read requests, word buffer, output format  2
ozk_word_gearbox       4-word buffer read one pair at a time
ozk_ilc_pass           pass sequence, error and operand select    2
ozk_ilc_law            linear law, law select, both lanes         32
ozk_ilc_gain           gain law for one sample                    19
ozk_recip              reciprocal, seed table and Newton step     4
ozk_ilc_clip           magnitude clip for one sample              9
ozk_ilc_writer         4 pairs into a word, 2-word write queue
ozk_norm_acc           sum of squares and FP32 conversion         8
ozk_ilc_diverge        divergence and reference comparisons       4
ozk_ilc_step           automatic step, sum and 29-bit division    32
=====================  =========================================  =======

The step bound takes two stages in ``ozk_ilc_pass``, the product of the step
and Jmax and its compare with the shifted init gain. They settle during the
first two clocks of the stream and add no clock to a run. A pass run takes
N/2 clocks of stream plus the stream's own start latency and at most 44
clocks of pipeline, write and check. A rerun after a divergence repeats the
whole run.

Verification
------------

The unit testbench (``make test-ilc_unit``) drives ``ozk_ilc`` with a
behavioral capture memory that grants the playback in slot 0 and the pass
writes in slot 2, and with a behavioral read stream. Its expected values come
from ``dv/tb/ilc/ilc_cases.py``: exact integer models of the linear law, the
clip, the tracking pass, the norms, the divergence checks and the automatic
step, and a floating-point model of the gain law. The automatic step model is
also compared with the adaptation model of the reference model package.

The sequence first checks the automatic step for 30 sets of Jmin, Jmax and
init gain, among them both saturating ends, a zero init gain and the largest
one, then a second pair given during a division with another init gain, which
the testbench changes again after the valid clock, and an abort during a
division. It then runs an init pass, a linear
identification with one rescued and one aborted divergence, a gain-law
identification with beta halved, a tracking pass with unused samples, an
NMSE pass of 8192 samples with saturated errors, and two norms that differ
only in the low mantissa bits. Three update passes with automatic step follow,
one with no result in force and two with the step register at 0 and at
3/Jmax, where the gains are given one clock before the start.

The step bound is checked with the init gain at 0.625 and Jmax at 1.0, which
puts the bound at a step of 1.25 (10240). A step of 12000 in iteration 1 is
halved and converges to the noise floor in four more iterations. A step at the
bound is not halved, and one LSB of Jmax more halves it in iteration 2, after
which a Jmax of 0xFFFF fails the halved step in iteration 3. Steps of twice
the bound plus 1 and plus 2 are halved, and the second then fails in the same
iteration. A zero Jmax and the gain law leave a step of 0xFFFF alone. An
automatic step of 1.0 from gains of 0.625 is halved while the register step
is below the bound, and one of 0.5 from gains of 1.25 passes while the
register step is above it. A bound
detection followed by an error detection fails, and so does the reverse order.
An abort in the rerun of iteration 1 and one in iteration 2 are followed by
the same pass, the second of which is halved again because the abort cleared
the halving. Rho at its reset value of 2.0 closes the sequence. Every pass
takes ``i_loop_jmax`` on its start clock, and the testbench then drives a
value that would flip the decision. The reported norms and step are checked on
every clock to change only with ``o_pass_done`` or ``o_pass_fail``.

Every pass kind is then aborted at seven points: a random clock, the two
clocks after the start, the wait for the stream, mid-stream, while a write
waits for its slot, and the end check. The stream is either cut at the abort
or left to run out, and the playback is restarted on the next clock or with
the following pass. Every abort is followed by the same pass, started on the
first clock allowed and checked in full. The playback alone is aborted four
times. Each pass kind then meets a stream that never starts. Last comes a
reset in mid-pass followed by a start on the first clock after it. Playback
is checked on every clock for gaps, index, first flag, data and buffer
switches.

===========================================  ==========================
Check                                        Result
===========================================  ==========================
linear, init, clip, track samples            exact, 75813 samples
gain-law samples                             within 1 LSB (limit 4)
clipped magnitude above LIM                  none
norms and divergence decisions               exact, 93 passes
reruns and divergence failures               16 and 6, as modelled
norms or step changed inside a pass          never
playback gaps or wrong pairs                 none in 125123 pairs
buffer switch after ``o_pass_done``          17 clocks at most
pass overhead per run                        44 clocks at most
automatic step                               exact, 30 sets, 32 clocks
aborts with done, fail or a late write       none in 34 aborts
``o_pass_busy`` after ``i_abort``            3 clocks at most (limit 4)
playback request after ``i_abort``           4 clocks at most (limit 4)
stream watchdog failure                      257 clocks, 4 of 4 passes
===========================================  ==========================
