Observation unit
================

The observation unit (``ozk_observation``) steers the shared observation
receiver, takes captures into the capture memory and delivers the aligned and
normalized observation to the ILC engine as the conditioned read stream. It
contains the capture memory (``ozk_capture_mem``), so every other unit reaches
REF, PLAY and OBS through one of its client ports.

=========================  ==========================================================
Module                     Function
=========================  ==========================================================
``ozk_obs_steer``          ORx select and settle count
``ozk_obs_capture``        capture controller, accumulation, repetition decisions
``ozk_obs_blank``          blanking check of every 256-sample block
``ozk_obs_slip``           delay slip check of every repetition and live shot
``ozk_obs_search``         delay search scan, peak and first fractional delay
``ozk_obs_search_stream``  word reads and the 16-lag correlator of the search
``ozk_obs_refine``         fractional refinement and gain read
``ozk_obs_gain_est``       inverse gain c and the loop gain extremes
``ozk_obs_accumulator``    48-bit sum of two terms a clock, no add wider than 32 bits
``ozk_obs_cond``           conditioned read stream and the two probe lanes of the refinement
``ozk_obs_reader``         word reader with a 4-word buffer, used three times
``ozk_farrow``             Farrow fractional delay
``ozk_obs_gain``           multiplication by the complex gain c
``ozk_word_pack``          pairs into capture words
``ozk_capture_mem``        five one-port RAMs on a fixed slot schedule
``ozk_ram_sp``             one-port RAM wrapper
=========================  ==========================================================

Capture memory
--------------

Organization
~~~~~~~~~~~~

Each memory has 1,024 words of 8 samples, so it holds up to 8,192 samples.
Sample ``n`` is in word ``n >> 3`` at position ``s = n mod 8``. Position ``s``
of a word with sample width ``W`` occupies bits ``2W*s + 2W - 1`` to
``2W*s``, with I in the upper half.

=========  ============  ==========  =========  =====================================
Memory     cap_mem_e     Word bits   Sample     Contents
=========  ============  ==========  =========  =====================================
REF        0             256         Q1.15      reference yd or live chain input x
PLAY0      1             288         Q2.16      ILC signal u, first buffer
PLAY1      2             288         Q2.16      ILC signal u, second buffer
OBS0       3             320         20 bits    ORx sum, first bank
OBS1       4             320         20 bits    ORx sum, second bank
=========  ============  ==========  =========  =====================================

An OBS sample is the sum of up to 64 ORx samples with the ORx LSB, so a
single ORx sample at full scale reads 8192.

Slot schedule
~~~~~~~~~~~~~

A free-running 2-bit slot counter (``o_slot``) gives every RAM one access per
clock on a fixed schedule. Slots 0 to 2 are owned by one streaming client
each, and slot 3 is shared by the two background clients, APB and the
correlator (or the bin fitter), in round-robin order.
A streaming client therefore gets exactly one word every 4 clocks, which is
one pair per clock.

=======  ==========================  ====================  ======================  =============
Memory   Slot 0                      Slot 1                Slot 2                  Slot 3
=======  ==========================  ====================  ======================  =============
REF      playback read               capture write         conditioning read       background
PLAY0/1  playback read               conditioning read     pass write              background
OBS0/1   capture read (sum)          capture write         conditioning read       background
=======  ==========================  ====================  ======================  =============

The REF capture write arrives on ``CLIENT_CAPTURE_WR`` in a reference
capture and on ``CLIENT_CAPTURE_RD`` in a live capture. A live capture writes
REF and OBS in the same slot and reads no sum, so its REF write is carried by
the idle read port. A request for a memory that its client has no slot in, or
a read on a write slot, is a design error and is caught by an assertion.

While the delay search runs, the unit lends the two client ports of the
conditioned read stream on REF and OBS (``CLIENT_COND_REF`` and
``CLIENT_COND_OBS``) to it, and during a capture whose slip check reads REF it
lends the REF one to the slip check. The conditioned read stream and the
captures are idle while the search runs, and an assertion checks that neither
is started.

A port changes hands only between requests, because a borrower whose request
is waiting for its slot keeps the port until the grant. The owner of every
read is recorded at its grant, and the data are returned to that owner even
if the port has changed hands since. A REF read of the slip check is dropped
if its capture ends (done, fail or abort) before the data return, and so is
the read of a slip request that was still waiting when the capture ended.
Assertions check that read data reach only the client whose request was
granted, and that a lent port is not granted again while one of its reads is
outstanding. The slot schedule ensures the latter, since a port is granted at
most once every 4 clocks and its data return after 2.

Client protocol
~~~~~~~~~~~~~~~

Every client has one port of ``cap_req_t`` in and ``cap_rsp_t`` out, indexed
by ``cap_client_e``.

* A client raises ``req`` with ``mem``, ``addr``, ``we`` and ``wdata`` and
  holds all of them stable until ``gnt``.
* ``gnt`` is a one-clock pulse on the clock of the memory's slot.
* Read data is valid with ``rvalid`` exactly ``CAP_RD_LATENCY`` (2) clocks
  after the ``gnt`` clock and only then. It comes straight from the RAM and
  must be registered by the client before further logic.
* A read granted after a write grant to the same address returns the new
  data.

``gnt`` is combinational from ``req`` and the slot counter. A streaming client
must request one word ahead to keep its rate, because it can wait up to 3
clocks for its slot. A background request is granted within 11 clocks of its
first clock, since at most two other background clients are served before it.
The RAM inputs are registered after the grant, so a client never drives a RAM
directly.

RAM wrapper
~~~~~~~~~~~

``ozk_ram_sp`` has one port. Read data appears one clock after an enabled
read and is held until the next enabled access. A write returns the old word
of the address. There is no write mask and no reset.

In simulation the wrapper is a behavioral array. When ``SYNTHESIS`` is defined
an array of more than 4,096 bits is built from ASAP7 fakeram macros, and a
smaller one stays in flip-flops. The macro plan is chosen at elaboration. It
tiles the depth with one macro depth and the width with whole macros of the
widest shape of that depth plus one narrower shape for the remainder. Plans
are compared by macro bits plus 2,048 bits per macro. A word select and a hold
register follow the macros, because a fakeram output is not defined after a
clock without an access.

=======================  ==========================================
Array                    Macros
=======================  ==========================================
REF, 1,024 x 256         4 fakeram7_256x256
PLAY, 1,024 x 288        4 fakeram7_256x256 and 4 fakeram7_256x32
OBS, 1,024 x 320         4 fakeram7_256x256 and 8 fakeram7_256x32
=======================  ==========================================

Steering
--------

``i_steer_req`` with ``i_steer_chain`` sets ``o_orx_sel``. ``o_steer_ready``
is low after reset and rises ``CAP_SETTLE`` clocks after the first request. A
request for another chain drops it for ``CAP_SETTLE`` clocks, and a request
for the chain already selected changes nothing. ORx pairs are ignored while
``o_steer_ready`` is low. A capture does not start
while the receiver is settling, and a pair that arrives during settling
counts as a valid gap.

Captures
--------

A capture is started by ``i_cap_start`` with its mode, ``log2_n`` (10 to 13),
``log2_l`` (0 to 6), chain and strobe flag. The settle count, watchdog and
reject limit of ``i_cap_cfg`` and the delay of ``i_align`` are latched on the
start clock. ``o_cap_busy`` rises on the clock after the start and falls when
the capture has ended and its last memory request is granted.

``i_cap_start`` must be raised only while ``o_cap_busy`` is low, and an
assertion checks this. A new capture can be started on the first clock that
``o_cap_busy`` is low, because by then no pair of the previous capture is
being taken and no word of it is being packed, added or waiting for its slot
(assertion ``a_idle_quiet``).

ORx samples arrive at 14 bits, and in the Small-cell build the top places the
10-bit samples in the upper bits. The ORx pairs, the chain tap, the playback
position and ``o_steer_ready`` are
registered once on entry, so an ORx pair and the playback index of the same
clock stay together. The ``o_rep`` outputs show a pair one clock after it
arrived.

Reference capture
~~~~~~~~~~~~~~~~~

The chain input x of the named chain is written into REF from sample 0. The
capture starts at the next valid tap pair, or at the next valid pair with its
slot strobe when the strobe flag is set, and takes N/2 consecutive pairs. A
pair that is not valid is written as zero. ``o_cap_done`` follows the grant of
the last word.

Averaged capture
~~~~~~~~~~~~~~~~

ORx is accumulated into OBS over L accepted repetitions, locked to the
playback. The OBS index of an ORx pair is the playback index
(``i_play_index``) on the clock the pair arrives. A repetition starts on a
clock where all of the following hold:

* ``i_play_valid`` is high and ``i_play_index`` is a multiple of 8.
* The pair arrives at least ``CAP_SETTLE`` clocks after the last pair that
  came with ``i_play_new``.
* ``o_steer_ready`` is high.
* At least 16 clocks (``CAP_GAP_WORDS`` words) have passed since the last
  pair of the previous repetition.

A repetition takes N consecutive indices from its start index and wraps
modulo N, so every index is written once. Each repetition reads the committed
sum word from bank ``o_obs_bank`` and writes sum plus sample into the other
bank. The first accepted repetition of a capture writes the samples alone. An
accepted repetition flips ``o_obs_bank``, and a rejected one leaves it, so the
committed sum only ever holds accepted repetitions. ``o_cap_done`` is raised
14 clocks after the last pair of the L-th accepted repetition arrives. With
playback running without a break and no rejections, a capture takes
``L * (N/2 + 16) - 3`` clocks from its first pair to done.

Word timing is fixed relative to the clock T on which ``o_rep`` shows the
first pair of a word. The sum is requested at T + 1 and returns by T + 6, the add is at T + 7 and the
write is requested at T + 8 and granted by T + 11.

Live capture
~~~~~~~~~~~~

x is written into REF and ORx into the non-committed OBS bank in one shot of
N samples each. REF starts at the next valid tap pair (or strobe). OBS index
0 holds the ORx sample that arrived D samples after REF sample 0, with D the
integer delay of ``i_align``. An odd D is handled by pairing lane 1 of one ORx
pair with lane 0 of the next. The conditioned read stream then reads live
captures with offset zero. A shot is checked for a slip when the alignment is
known (see Slip check). An accepted shot flips ``o_obs_bank`` and ends the
capture. A rejected shot is retaken from the next start condition, no earlier
than 16 clocks after the last ORx pair of the rejected one, and the capture
fails with ``ERR_CAP_REJECTS`` when more shots than ``CAP_REJECT_LIMIT`` are
rejected.

Repetition decision
~~~~~~~~~~~~~~~~~~~

Every repetition, and every live shot, is accepted or rejected on the
``o_rep_decide`` clock, ``CAP_DECIDE_DELAY`` (12) clocks after ``o_rep_last``.
Its last OBS write is done by then and the next repetition cannot start before
16 clocks, so the next one always reads a committed sum that includes the
decision. A repetition is rejected when any reason below was flagged during it.

==============  ===============================================================
Reason          Flagged when
==============  ===============================================================
overrange       an ORx pair of the repetition has an overrange bit set
valid gap       an ORx pair is not valid, the playback is not valid, does not
                show the expected index or starts a new signal, or in a live
                shot a tap pair is not valid
blanking        the mean power of a 256-sample block of the repetition is
                below ``CAP_BLANK_THRESHOLD``
slip            the repetition matches the expected lag pattern better when it
                is shifted by one sample (see below)
==============  ===============================================================

The repetition is also shown on ``o_rep``, ``o_rep_index``, ``o_rep_first``,
``o_rep_last`` and ``o_rep_decide`` for monitoring outside the unit. All
reasons are found inside the unit.

A rejected repetition is counted once, under the lowest reason code it has.
The four counters (``o_reject_count``) saturate at 255 and are cleared when a
capture starts.

Slip check
~~~~~~~~~~

Every repetition of an averaged capture, and every shot of a live capture
with the alignment known, is correlated at three lags with a window signal
``w``. When ``i_align.known`` is high on the start clock, ``w``
is REF and the lags are the delays Dw - 1, Dw and Dw + 1, so a slip within a
capture and a slip since the alignment are both seen. Dw is the lag of the
chain's last delay search when that search stored a pattern and its lag is D
or D + 1 of the alignment in force. Otherwise Dw is the whole sample nearest
the alignment, D when the fraction is below one half and D + 1 from one half
on, and the flat pattern is used. Centring on D alone would put the
correlation peak of an estimate just under a whole delay (D = 65 with a
fraction of 0.9996 for a plant at 66) on lag +1 and reject every repetition
as late. Otherwise, as in the
first capture of an identification, ``w`` is the committed OBS sum with its
four lowest bits dropped, and the first accepted repetition is not checked.
The sequencer must therefore present ``known`` low until the alignment of the
identification is found. The OBS sum is always compared with the flat
pattern, whatever pattern the chain has stored, because a repetition that has
not slipped peaks symmetrically at lag 0 against it.

A live shot has D applied at capture time, since OBS index ``j`` holds the
ORx sample that arrived D samples after REF sample ``j``. Its window is
therefore REF at index minus (Dw - D), and Dw - D is 0 or 1. It is 1 when the
stored lag is D + 1 or, with the flat pattern, when the fraction is one half
or more. The lags, the pattern and the rule are otherwise those of an
averaged repetition. A live shot with D below 9 is not checked, because the
check requests each REF word when the first ORx pair of the matching OBS word
arrives, and with a shorter delay that request can be granted before the shot
has written the word. The loop delay includes the 56-sample actuator
latency, so it is never that short.

The sums are taken over every sample of the words that take part. With
``y(n)`` the ORx sample at position ``n`` of the repetition and ``w(n)`` the
window sample at the same index (REF at index minus Dw, or minus Dw - D in a
live shot), the unit accumulates

``C(l) = sum y(n) conj(w(n - l))`` for ``l`` = -1, 0, 1,

``Ey = sum |y(n)|^2`` and ``Ew = sum |w(n)|^2``,

over ``n`` = 8 to N - 41, which are words 1 to N/8 - 6. Every sample enters
the sums with the same weight. The window reaches one sample beyond these
words on either side, to ``w(7)`` and ``w(N - 40)``. The sums of a word are
formed on the clock the capture adds the next word, because lag -1 at its
last sample needs the first window sample of that word. Word 0 is loaded for
its last window sample only, since the REF word before it is not read, and
the last five words are left out so that the decision is ready on the
``o_rep_decide`` clock. A slip that starts in the last 40 samples of a
repetition is therefore seen in the next one.

With ``Q(l) = |C(l)|^2`` and the stored pattern ``P(l)``, the repetition is
rejected as slipped when both of the following hold:

* ``max(Q(-1), Q(0), Q(1)) > COHERENCE * Ey * Ew``, with
  ``CAP_SLIP_COHERENCE`` in unsigned Q1.15. Noise-only input stays below it
  and is accepted. The largest lag is taken because a one-sample slip from a
  fraction near one half leaves lag 0 about 1.5 samples from the signal,
  where a signal filling the 200 MHz band keeps only about 0.42 of its power.
* ``Q(1)^2 * P(-1) > Q(0)^2 * P(1)`` (late by one sample) or
  ``Q(-1)^2 * P(1) > Q(0)^2 * P(-1)`` (early by one sample).

The second rule compares the ratio of neighbouring lags with the ratios of
the pattern unshifted and shifted by one sample, and takes the nearer one on a
logarithmic scale. With a flat pattern it reduces to a lag maximum that is no
longer at lag 0. The pattern of a chain is stored when its delay search
ends with a delay, and it is cleared by a search that fails. A chain without
a stored pattern uses a flat one. Near a fraction of one half, lags 0 and 1
are then almost equal and a small drift can reject repetitions that have not
slipped, so a chain whose alignment was written through APB should be
searched again before tracking.

The REF words are read in slot 2 of REF, which the conditioned read stream
leaves idle during a capture. An assertion checks that the two never overlap,
and another that a live shot reads only REF words it has already written.

The correlation sums are held in 48 bits, each as a 32-bit low word and an
upper word that takes the carry one clock later. The decision cuts every
quantity to a 16-bit mantissa with a shared exponent, which is exact enough
for the comparisons above but not for ties. It runs in ten pipeline stages
after ``o_rep_last``, so the slip reason is set one clock before the
``o_rep_decide`` clock.

Errors
~~~~~~

=====================  ==============================================================
Code                   Condition
=====================  ==============================================================
``ERR_CAP_REJECTS``    more repetitions rejected than ``CAP_REJECT_LIMIT`` in the capture
``ERR_CAP_WATCHDOG``   ``CAP_WATCHDOG`` clocks have passed since the start clock
=====================  ==============================================================

``o_cap_fail`` pulses with the code on ``o_cap_err``, and ``o_cap_reason``
holds the commonest reason (the lowest code on a tie). The rejection failure
comes 2 clocks after the decision that exceeded the limit. The watchdog counts
in every state, so a capture that has not ended before raises ``o_cap_fail``
exactly ``CAP_WATCHDOG + 2`` clocks after the ``i_cap_start`` clock.
``i_cap_abort`` ends a capture without done or fail.

A fail or an abort stops both streams at once. The pairs of a word that is
not yet complete are dropped, and the complete words are still written before
``o_cap_busy`` falls, to the non-committed OBS bank or to REF. The slip check
is ended with the capture, on the abort clock or on the ``o_cap_fail`` clock.

Alignment estimation
--------------------

``i_align_start`` starts the delay search on the committed OBS bank of the
last capture, which must be the first averaged capture of an
identification. The search uses N and the chain of that capture and reads
REF and OBS on their conditioning slots (slot 2), so it never waits for a
background grant.

The window is set by ``i_search_window`` with its first lag (``start``) and
its number of lags (``lags``, 1 to 256). One guard lag is added at each end,
so lags ``start - 1`` to ``start + lags`` are computed. For each lag ``d`` the
search forms

``c(d) = sum y(m) conj(REF(m - d))`` for ``m`` = 0 to 1,023,

with ``y`` the OBS sum cut to its top 16 bits and the REF index taken modulo
N. Sixteen lags are computed per pass over the 1,024 samples, at the word
rate of the capture memory. Each slot round brings one REF word and one OBS
word, and the 16 lags take two OBS samples a clock against a window of four
REF words, so an OBS word is used up in exactly one round.

A pass needs 131 REF words. The REF words of a pass are those of the pass
before it moved down by two words, so the first three words of every pass are
kept and used again by the next one. A pass after the first then reads 128
REF and 128 OBS words and loads the first four words of its window on one
clock. The second pass waits one slot round for its two new words, and from
the third pass on every pass takes 128 rounds (512 clocks) without a gap.
Each lag sum is held in 48 bits as a 32-bit low word and an upper word that
takes the carry one clock later. The first term of a pass loads the sum
instead of adding to it, and the finished sums of the previous pass are copied
out on that clock and scanned one lag a clock while the next pass runs.

The peak of ``|c|^2`` is found in lag order, and the first of equal values
wins. A peak on a guard lag ends the search with ``o_align_fail`` and
``ERR_OUT_OF_WINDOW``, and the update carries ``known`` low. Otherwise the
parabola through the peak and its two neighbours gives

``delta = (p(+1) - p(-1)) / (4 p(0) - 2 p(-1) - 2 p(+1))``

from the ``|c|^2`` values ``p``, with the quotient from ``ozk_seq_div``
rounded down to 16 fraction bits. The delay ``peak + delta`` is split into
D and a fraction in [0, 1). The same values at D - 1, D and D + 1 are kept
as the slip pattern of the chain.

Fractional refinement
~~~~~~~~~~~~~~~~~~~~~

The parabola is biased by up to 0.03 samples for a 200 MHz signal at
614.4 Msps, so the first estimate ``t0 = peak + delta`` is refined on the
capture itself. The unit borrows the conditioned read stream for one pass
over all N samples of the capture, with L of the capture and c = 1. Three
Farrow filters read the same OBS words side by side. The filter of the
stream itself reads at ``t0 + 1/4``, and the two probe lanes of
``ozk_obs_cond`` read at ``t0 - 1/4`` and ``t0``. A probe lane whose whole
delay is one below that of the stream takes its window one sample earlier,
and the OBS read then starts at ``D - 3`` instead of ``D - 2``. For each
probe the pass forms

``C = sum y_norm(i) conj(yd(i))`` for ``i`` = 0 to N - 1,

with ``y_norm`` cut to 16 bits (1.0 is 16384) and ``yd`` the REF sample. The
three sums are shifted left together, one bit a clock, until one of them
fills its top two bits, and their top 16 bits give the powers ``q`` (the
squared magnitudes with four bits dropped). The estimate is then

``t = t0 + (q(+) - q(-)) / (8 (2 q(0) - q(-) - q(+)))``

with the quotient from ``ozk_seq_div`` rounded down to 16 fraction bits and
limited to a quarter sample. A curvature that is not positive leaves ``t0``
in place. ``t`` is split into D and the fraction.

The three filters of the refinement use fine taps (Q1.15, see Farrow taps
below) and not the Q2.13 taps of the stream. On a flat 100 MHz carrier at
614.4 Msps the correlation power falls by only about 0.6 % over a quarter
sample, and the fit turns a gain difference ``e`` between the outer probes
into a delay error of about ``22 e`` samples. Rounding each fine tap on its
own would leave the three filters a few parts in 10,000 apart in gain, which
is why the remainder of each tap is carried into the next. The in-band gains
of the three probes then differ by less than 4 parts in 100,000 on that
carrier. The powers are not divided by the energy of each filtered capture,
because the ORx noise power through the filter depends on the fraction and
would bias the fit.

ORx noise adds a random error whose spread falls with the square root of the
number of samples correlated. The pass therefore reads the whole capture and
not only the 1,024 samples of the search, which would spread the estimate
about 2.8 times wider at N = 8,192.

=============================  =================  ===========================  ================
Top-level test                 Capture            Delay error                  Test limit
=============================  =================  ===========================  ================
``identify_align_sweep``       N = 2,048          +0.0020 worst of 20          0.005
                                                  fractions, 0.0008 rms
``identify_align_carrier``     N = 2,048          +0.00175 worst of 144,       0.005
                                                  0.0007 rms
``identify_clocks``            N = 8,192, L = 16  +0.0001                      0.005
=============================  =================  ===========================  ================

Both sweeps run at L = 1 with the ORx at 40 dB SNR, on signals that repeat
in N. Without ORx noise a model of the refinement stays within 0.0015
samples on the tone carrier of ``identify_align_carrier``, and within
0.0003 samples with unrounded taps. A capture of a signal that does not
repeat in N holds a jump where the playback wraps, and the probes misplace
it because its content lies far outside the band of the taps, so the error
then depends on the signal, and on carriers of 100 MHz or wider at
N = 2,048, L = 1 and 40 dB SNR it is 0.0015 samples rms with every estimate
within 0.008 samples.

Gain and loop gain extremes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second pass reads all N samples at D and the refined fraction, again with
c = 1, so ``obs_pair`` carries the filter output ``y_norm`` unchanged. Every
sample whose ``use_sample`` bit is set enters the gain sums and the ratio
check.

The complex gain is ``g = S / E`` with the exact integer sums

``S_I = sum (y_I yd_I + y_Q yd_Q)``, ``S_Q = sum (y_Q yd_I - y_I yd_Q)`` and
``E = sum (yd_I^2 + yd_Q^2)``,

held in 48 bits. The sums take their operands at 16 bits, as the refinement
passes do.

=========  ====================================  ==============  ========
Operand    Taken from                            Format          1.0
=========  ====================================  ==============  ========
``y``      ``obs_pair >> 2``, rounded down       signed 16 bits  16384
``yd``     ``ref_pair >> 1``, the REF sample     signed 16 bits  32768
=========  ====================================  ==============  ========

The loop gain extremes are

``Jmin = min |y_norm| / (|g| |yd|)`` and ``Jmax = max |y_norm| / (|g| |yd|)``

over the samples with ``|yd|`` at or above ``i_amp_threshold`` (Q1.15,
latched at ``i_align_start``), with ``y_norm`` at its full 18 bits.
``ozk_ilc_step`` takes them for the automatic step. The pass finds the
sample of each extreme by its squared ratio, which needs no square root per
sample, and computes the ratio of those two samples in FP32 at the end. The
arithmetic below defines every bit of c, Jmin and Jmax, with ``>>`` an
arithmetic shift right (floor).

Squares of one sample
^^^^^^^^^^^^^^^^^^^^^

#. ``Y2 = y_I^2 + y_Q^2`` from the 18-bit ``obs_pair`` (Q2.16) and
   ``D2 = yd_I^2 + yd_Q^2`` from the REF sample (Q1.15). Both are exact, Y2 in
   36 bits and D2 in 32 bits.
#. The sample is taken when ``D2 >= thr^2`` and ``D2 > 0``, with ``thr``
   the threshold. This is ``|yd| >= thr`` without rounding.

Each 18-bit part is split as ``y = 4 h + l`` with ``h = y >> 2`` and
``l = y mod 4``, so that Y2 is formed from 16 x 16 products as
``16 (h_I^2 + h_Q^2) + 8 (h_I l_I + h_Q l_Q) + l_I^2 + l_Q^2``.

Choice of the extremes
^^^^^^^^^^^^^^^^^^^^^^

The samples are ordered by a key that approximates ``Y2 / D2``.

#. ``ly`` and ``ld`` are the bit positions of the leading ones of Y2 and
   D2. The mantissas ``A`` and ``B`` are the top 16 bits of
   ``Y2 << (35 - ly)`` and ``D2 << (35 - ld)`` in 36 bits, rounded down. A is
   0 when Y2 is 0.
#. ``R`` is the reciprocal of B from ``ozk_recip`` (next section).
#. ``p = A * (R >> 1)``, which lies in [2^29, 2^31) when Y2 is not 0.
#. The key is a positive FP32 word with a truncated fraction. It is
   ``(127 + ly - ld) * 2^23 + ((p >> 7) mod 2^23)`` when ``p >= 2^30`` and
   ``(126 + ly - ld) * 2^23 + ((p >> 6) mod 2^23)`` otherwise. A sample with
   ``Y2 = 0`` has the key 0.
#. Each lane keeps the smallest and the largest key of the pass with the Y2
   and D2 of their sample. A key replaces the kept one only when it is
   strictly smaller (or larger), so the earlier sample wins a tie. A
   positive FP32 word orders like an unsigned integer.
#. Between the lanes, lane 1 is taken only when its key is strictly smaller
   (or larger) than that of lane 0.

For example, ``y = 1843 - 517j`` and ``yd = 1000 - 260j`` give
``Y2 = 3663938``, ``D2 = 1067600``, ``A = 57249``, ``B = 33362``,
``R = 64368``, ``p = 1842501816`` and the key ``0x405BA4B1``, which is
3.4319270 against the exact ``Y2 / D2`` of 3.4319389.

The key lies between ``(1 - 7 * 2^-16) Y2 / D2`` and
``(1 + 2 * 2^-16) Y2 / D2``. Two samples whose ratios differ by less than
about 7e-5 can therefore be ordered wrongly, and only then does the result
come from a sample other than the extreme of the definition.

Reciprocal
^^^^^^^^^^

``ozk_recip`` takes one Newton step from a 256-entry seed table in 4 clocks.

#. ``i = (B >> 7) mod 256``, the eight bits below the leading one.
#. ``s = T(i)`` with ``T(i) = round(2^25 / (513 + 2 i))``, which is 2^16
   divided by the centre of bin i of [1, 2). No entry falls on a tie. The
   table is generated by ``scripts/gen_ilc_tables.py``.
#. ``t = B * s`` (32 bits) and ``K = (2^32 - t) >> 15`` (17 bits).
#. ``R = (s * K) >> 16``, with 1.0 at 65536. R lies in [2^15, 2^16], and an
   assertion checks this.

FP32 steps
^^^^^^^^^^

The integers go to FP32 through ``ozk_fp_from_fixed``, and each step below is
one operation rounded under the FP32 rules of the solver document (FP32
arithmetic). E enters with a factor of 64, so k, c and ``|c|`` carry it until
the output. The ratios enter with a factor of 1/64, which cancels it.

#. ``Sr = S_I * 2^-29``, ``Si = S_Q * 2^-29`` and ``Ef = E * 2^-24``, each
   rounded once from the exact integer.
#. ``P = Sr * Sr + Si * Si``, the two products and the sum each rounded.
#. A zero P ends the pass with ``S = 0`` (see Results).
#. ``r = rsqrt(P)``.
#. ``k = Ef * (r * r)``.
#. ``c_I = Sr * k`` and ``c_Q = Si * (-k)``.
#. ``m = Ef * r``, which is 64 ``|c|``.
#. For the sample of the smallest key, ``q = Y2 * 2^-32`` and
   ``d = D2 * 2^-18``, each rounded once from the exact integer, which are
   ``|y_norm|^2`` and ``(64 |yd|)^2``. Then ``t = q * d`` and
   ``low = q * rsqrt(t)``, which is ``|y_norm| / (64 |yd|)``. A zero t is
   replaced by 1.0 before the square root, so the program keeps its length.
   This happens only when q is 0, and ``low`` is then 0.
#. ``high`` is formed in the same way from the sample of the largest key.
#. ``Jmin = low * m`` and ``Jmax = high * m``.

``rsqrt`` is ``ozk_fp_rsqrt`` of the solver document (Reciprocal square
root). With ``e`` the exponent field of its operand and ``f`` the top seven
fraction bits, the table is indexed by ``{e mod 2, f}`` and holds

``seed = min(255, round(256 (2 / sqrt(v) - 1)))`` with
``v = 1 + (f + 0.5) / 128``, doubled when e is even.

The start value is the FP32 word with exponent field ``(380 - e) >> 1`` and
fraction ``seed * 2^15``. Two Newton steps
``y = y * (1.5 - (x/2) * (y * y))`` follow for the operand x, every
operation rounded. ``scripts/gen_rsqrt_seed.py`` generates the table.

The results are converted by ``ozk_fp_to_fixed`` with 12 fraction bits,
rounded to nearest with ties to even and saturated to 31 bits, and then
limited to their own formats. Because ``c_I`` and ``c_Q`` carry the factor
of 64, 12 fraction bits give Q6.18 for them. The FP32 steps of ``low`` and
``high`` add a relative error of a few parts in 10^7, so Jmin and Jmax
differ from the ratio of their sample by little more than the Q4.12
rounding.

==============  =================  =============================================
Result          Format             Rounding and limit
==============  =================  =============================================
S_I, S_Q, E     signed, 48 bits    exact
Y2, D2          unsigned, 36 and   exact
                32 bits
keys            FP32               fraction truncated
c_I, c_Q        signed Q6.18       nearest even, saturated to 24 bits
Jmin, Jmax      unsigned Q4.12     nearest even, saturated to 65535
==============  =================  =============================================

The ratio pipeline takes 11 clocks from ``obs_pair`` to the kept keys, and
the 32-clock drain after the pass covers it. The FP32 program runs 29 steps,
of which the two extremes take 10, including two square roots of 50 clocks.

The smallest and largest ratio usually come from samples just above the
threshold. There ``y_norm`` (cut to 16 bits) and ``yd`` span only a few
hundred LSB, so rounding moves a ratio by up to about 0.2 %, and the extremes
pick the sample where it moved most. In ``identify_auto_step`` this puts
2/(Jmin + Jmax) 0.0008 to 0.0020 away from the same figure of a
floating-point model of the capture. The integer model of the conditioned
stream that the test uses agrees with ``CH_LOOP_GAIN`` within half a Q4.12
LSB in both jobs.

Results
~~~~~~~

``o_align_done`` pulses with ``o_align_update.valid`` when c is known.
``o_align_update`` then carries ``known`` high, D, the refined fraction, c and
the step of ``i_align``. ``o_gain_extremes_valid`` pulses on the same clock
with ``o_jmin`` and ``o_jmax``, unless no sample reached the threshold. The
extremes hold until the next alignment. The register block keeps them for
the chain of ``o_align_update`` in ``CH_LOOP_GAIN``.

A search that fails raises ``o_align_fail`` one clock after the search ends.
A gain pass with ``S = 0`` also fails, with ``ERR_OUT_OF_WINDOW``, because the
capture holds no correlated signal. In both cases ``known`` is low and the
gain is that of ``i_align``.

The slip pattern of the chain is stored with the result, together with the
lag of the search peak that it was measured at. The slip check above gives
when it is used.

While the alignment runs, ``o_cond`` shows no valid pair and ``o_cond_busy``
stays low. Neither ``i_cond_start`` nor ``i_cap_start`` may be raised then,
because the search and the passes read the committed OBS bank on the
conditioning slots, and the slip check of a capture would borrow the REF one.

With N = 8,192 and a window of 256 lags the search, the refinement and the
gain estimate take 17,499 clocks from the ``i_align_start`` clock to the
result, of which the search takes 8,780 (``make test-observation_budget``).
The probe pass and the gain pass each take N/2 clocks plus their start
latency. The time does not depend on the data, apart from a few clocks of
slot phase and of normalization in the refinement. The architecture's
identification budget gives 15,000 clocks to this step, which is not met.
The search is bound by its 32 complex products a clock, and each pass by the
one REF word that slot 2 gives every four clocks, so the step cannot go
below about 17,000 clocks without a second REF read slot or a wider search.
A whole identification with N = 8,192, K = 8 and L = 16 and the alignment
estimated takes 731,834 clocks from the command to the interrupt
(``make test-identify_clocks``), against the specification's 800,000.

Conditioned read stream
-----------------------

``i_cond_start`` starts one pass over N samples. The PLAY buffer, N, L, the
mode and the alignment (D, fraction, c) are latched on the start clock. The
stream reads REF (slot 2), the named PLAY buffer (slot 1) and the committed
OBS bank (slot 2) through three word readers. Output starts once the filter
taps are computed and every reader holds two words. The first pair appears 56
clocks after the ``i_cond_start`` clock, and the stream then gives one pair
per clock without a pause. The fields of ``cond_stream_t`` are listed below.

============  ==========================================================
Field         Contents
============  ==========================================================
valid         high for the N/2 pairs of the pass
first         pair with index 0
last          pair with index N - 2
index         sample index of lane 0
use_sample    per lane, low where the filter window leaves a live capture
ref_pair      REF sample shifted left by one (Q2.16)
play_pair     PLAY sample (Q2.16)
obs_pair      y_norm (Q2.16)
============  ==========================================================

For output sample i the observation is

``y_norm(i) = c * F(i + D + mu) / L``

where ``F`` interpolates the OBS samples, ``mu`` is the fraction
(``align_t.frac``, Q0.16) and D is taken modulo N. In a live pass D is zero
because the capture applied it. The gain c is ``align_t.gain_i`` and
``gain_q``, signed Q6.18.

Datapath
~~~~~~~~

#. The OBS sum is scaled by ``(S * 8 + L/2) >> log2(L)`` into a 17-bit sample
   with three bits below the ORx LSB, so 1.0 is 65536.
#. The Farrow filter weights six OBS samples at offsets -2 to 3. The
   weights are cubics in the fraction, evaluated once per pass as given in
   the next section.
#. Each of the six products ``w_k x(i + k)`` is shifted right by 4 before
   they are summed. The output ``F = (sum + 256) >> 9`` is rounded half up
   to Q2.16 and saturated to 18 bits.
#. c is cut to 14-bit mantissas ``m = c >> s`` on the start clock. The shift
   is ``s = h - 12``, where h is the highest set bit of ``v_I | v_Q`` with
   ``v = c`` for a part of zero or more and ``v = -c - 1`` otherwise, and
   ``s = 0`` when h is below 13. The real part of the product is
   ``(F_I m_I - F_Q m_Q + 2^(17 - s)) >> (18 - s)``, and the imaginary part
   is formed alike from ``F_I m_Q + F_Q m_I``. Both are rounded half up to
   Q2.16 and saturated to 18 bits. With c = 1 (262144) the shift is 6 and
   the filter output passes unchanged.

In an averaged pass the OBS samples are read circularly from ``D - 2``, so
the window is complete for every sample. In a live pass samples 0 and 1 and
the last three samples do not have a full window, and their ``use_sample``
bit is low.

The Farrow filter splits each 17-bit sample at its LSB. The upper 16 bits
are multiplied by the 16-bit tap, and the tap selected by the LSB is added
back in the next stage. The gain multipliers are 18 x 14 bits. From the OBS
word to ``obs_pair`` the path has 11 register stages, and REF and PLAY are
delayed to match. The observation runs 7 pairs ahead of REF and PLAY, one
more than the window of the stream needs, so that a probe lane can reach one
sample further back.

Farrow taps
~~~~~~~~~~~

The filter output for sample ``i`` is ``F(i + mu) = sum_k w_k(mu) x(i + k)``
over the offsets ``k`` = -2 to 3, with ``w_k(mu) = sum_p C(k, p) mu^p`` for
``p`` = 0 to 3. The coefficients ``C`` are constants of the design, signed
Q2.16 (1.0 is 65536) in 18 bits.

=========  =======  =======  =======  =======
Offset k   p = 0    p = 1    p = 2    p = 3
=========  =======  =======  =======  =======
-2         -31      5133     -6723    1596
-1         93       -38292   56967    -18701
0          65458    -16799   -96835   48151
1          -26      66017    47617    -48151
2          66       -19538   863      18701
3          -25      3526     -1936    -1596
=========  =======  =======  =======  =======

They are the least-squares fit of ``exp(j 2 pi f mu)`` by
``sum_k w_k(mu) exp(j 2 pi f k)`` over 241 frequencies evenly spaced on
``|f| <= 0.17`` of the sample rate and 81 fractions evenly spaced on
``[0, 1]``, real and imaginary parts weighted alike, each multiplied by
65536 and rounded to the nearest integer. ``scripts/gen_farrow_table.py``
computes them and writes the package ``ozk_farrow_pkg``.

The weights are computed once per pass from the fraction register ``f``
(``align_t.frac``, Q0.16) exactly as follows, where ``>>`` is an arithmetic
shift and ``m = f >> 3`` holds the top 13 bits of the fraction.

#. ``a = C(k, 3)``
#. ``a = ((a * m) >> 13) + C(k, p)`` for ``p`` = 2, 1 and 0 in turn
#. ``w_k = (a + 4) >> 3``, signed Q2.13

For example, ``f`` = 19661 (0.3) gives the weights 118, -847, 6626, 2845,
-652 and 102 over 8192, which sum to exactly 1.0.

The probe pass of the refinement uses fine taps, signed Q1.15, from the same
steps carried with three more fraction bits. They are computed for ``k`` = -2
to 3 in turn, with ``r`` = 8 for the first tap.

#. ``b = 8 C(k, 3)``
#. ``b = ((b * m) >> 13) + 8 C(k, p)`` for ``p`` = 2, 1 and 0 in turn
#. ``w_k = (b + r) >> 4``, and ``r = (b + r) mod 16`` for the next tap

The six fine taps therefore sum to within half an LSB of the polynomial. For
``f`` = 19661 they are 473, -3386, 26504, 11380, -2606 and 407 over 32768.
Every ``a`` stays within +-65,458 and every fine tap within +-32,729, so both
kinds fit in 16 bits, and the filter holds a Q2.13 tap as a Q1.15 tap with
its two lowest bits clear. The conditioned stream is therefore the same with
either register format.

Alignment accuracy
~~~~~~~~~~~~~~~~~~

The alignment error of the whole stream must stay below -50 dB NMSE over the
occupied band (200 MHz at 614.4 Msps). The filter alone, with its quantized
coefficients, reaches -73.9 dB for the worst fraction over ``|f| <= 100`` MHz.
Six taps are used because the best four-tap cubic reaches only -53 dB, which
leaves no room for the delay estimate and the ORx noise.

Ports
-----

ozk_observation
~~~~~~~~~~~~~~~

``CHAINS`` sets the number of chain taps.

=====================  ===  =======================================  ==============================================
Port                   Dir  Type                                     Description
=====================  ===  =======================================  ==============================================
i_clk, i_rst_n         in   logic                                    clock, synchronous reset (active low)
i_cap_cfg              in   cap_cfg_t                                settle, watchdog, reject limit, blank threshold, slip coherence
i_align                in   align_t                                  alignment of the chain being worked, ``known`` selects the slip window
i_orx                  in   orx_stream_t                             ORx pairs, 14 bits, after the port
i_tap                  in   tap_stream_t [CHAINS]                    chain input taps of all chains
i_steer_req            in   logic                                    steer request
i_steer_chain          in   [CHAIN_W-1:0]                            chain to steer to
o_orx_sel              out  [CHAIN_W-1:0]                            chain routed to the receiver
o_steer_ready          out  logic                                    receiver settled
i_play_index           in   [CAP_INDEX_W-1:0]                        playback index of the pair entering the actuators
i_play_valid           in   logic                                    playback pair valid
i_play_new             in   logic                                    playback starts its current signal
i_cap_start            in   logic                                    capture start pulse
i_cap_abort            in   logic                                    capture abort pulse
i_cap_mode             in   cap_mode_e                               reference, averaged or live
i_cap_log2_n           in   [3:0]                                    log2 N, 10 to 13
i_cap_log2_l           in   [2:0]                                    log2 L, 0 to 6
i_cap_chain            in   [CHAIN_W-1:0]                            chain whose tap is captured
i_cap_use_strobe       in   logic                                    start REF at a slot strobe
o_cap_busy             out  logic                                    capture in progress
o_cap_done             out  logic                                    capture done, one clock
o_cap_fail             out  logic                                    capture failed, one clock
o_cap_err              out  err_e                                    failure code
o_cap_reason           out  reject_e                                 commonest reject reason
o_reject_count         out  [REJECT_REASONS][REJECT_COUNT_W]         rejects per reason in this capture
o_obs_bank             out  logic                                    committed OBS bank
o_rep                  out  orx_stream_t                             ORx pair of the repetition, valid inside it
o_rep_index            out  [CAP_INDEX_W-1:0]                        OBS index of that pair
o_rep_first            out  logic                                    first pair of a repetition
o_rep_last             out  logic                                    last pair of a repetition
o_rep_decide           out  logic                                    decision clock
i_align_start          in   logic                                    start of the delay search, one clock
i_search_window        in   search_window_t                          first lag and number of lags of the search
o_align_busy           out  logic                                    search in progress
o_align_done           out  logic                                    delay found, one clock
o_align_fail           out  logic                                    search failed, one clock
o_align_err            out  err_e                                    ``ERR_OUT_OF_WINDOW`` after a failure
o_align_update         out  align_update_t                           chain and alignment, valid with done or fail
i_amp_threshold        in   mag_t                                    ``ilc_cfg_t.amp_threshold``, lowest ``|yd|`` for Jmin and Jmax
o_gain_extremes_valid  out  logic                                    Jmin and Jmax valid, one clock with done
o_jmin                 out  loop_gain_t                              smallest normalized gain, Q4.12
o_jmax                 out  loop_gain_t                              largest normalized gain, Q4.12
i_cond_start           in   logic                                    read stream start pulse
i_cond_play_buffer     in   cap_mem_e                                PLAY0 or PLAY1
i_cond_log2_n          in   [3:0]                                    log2 N
i_cond_mode            in   cap_mode_e                               averaged or live
i_cond_log2_l          in   [2:0]                                    log2 L of the capture read
o_cond                 out  cond_stream_t                            conditioned read stream
o_cond_busy            out  logic                                    read stream in progress
i_cap_play_req         in   cap_req_t                                playback client
o_cap_play_rsp         out  cap_rsp_t
i_cap_pass_req         in   cap_req_t                                pass write client
o_cap_pass_rsp         out  cap_rsp_t
i_cap_apb_req          in   cap_req_t                                APB client
o_cap_apb_rsp          out  cap_rsp_t
i_cap_corr_req         in   cap_req_t                                correlator client
o_cap_corr_rsp         out  cap_rsp_t
o_slot                 out  [1:0]                                    slot counter
=====================  ===  =======================================  ==============================================

ozk_capture_mem
~~~~~~~~~~~~~~~

=========  ===  ================================  ================================
Port       Dir  Type                              Description
=========  ===  ================================  ================================
i_clk      in   logic                             clock
i_rst_n    in   logic                             synchronous reset, active low
i_req      in   cap_req_t [CAP_CLIENTS]           requests, indexed by cap_client_e
o_rsp      out  cap_rsp_t [CAP_CLIENTS]           responses, indexed by cap_client_e
o_slot     out  [1:0]                             slot counter
=========  ===  ================================  ================================

ozk_ram_sp
~~~~~~~~~~

Parameters ``DEPTH`` (default 1024) and ``WIDTH`` (default 32).

=========  ===  ======================  ================================
Port       Dir  Width                   Description
=========  ===  ======================  ================================
i_clk      in   1                       clock
i_en       in   1                       access enable
i_we       in   1                       write
i_addr     in   $clog2(DEPTH)           word address
i_wdata    in   WIDTH                   write data
o_rdata    out  WIDTH                   read data, one clock after a read
=========  ===  ======================  ================================

Verification
------------

The unit test (``make test-observation_unit``) drives the unit from a Python
model in ``dv/tb/observation``. Expected values come from the model, and the
simulation supplies only the observed values. Every grant, request and read
of every client is logged and checked against the slot map, the read latency,
the contents of a memory model and the 11-clock background bound. A grant to
either capture client, or a pair on ``o_rep``, while ``o_cap_busy`` is low
fails the test. Every run of one capture in the slip cases (``slip_sum``,
``slip_ref``, ``slip_clean``, ``slip_whole``, ``live_slip`` and
``slip_tones``) also compares the sums C(-1), C(0), C(1), Ey and Ew that the
decision takes on the last pair of every repetition and live shot with the
model's, which must be equal.
The RAM wrapper is tested on its macro tiling by ``make test-observation_ram``
with behavioral stand-ins for the fakeram macros, which scramble their output
on every clock without an access.

==================  =========================================================  ==============================
Case                Stimulus                                                   Result
==================  =========================================================  ==============================
slots               random traffic on the four outside clients, 6,000 clocks   5,698 grants, worst wait 7
averaged            N = 1,024, L = 4, four slot phases, overrange on the last  1,024 sums exact in each phase
                    pair of a repetition, a valid gap, a slip reason forced
                    on the slip check's output
reject limit        overrange in every repetition, limit 2                     ERR_CAP_REJECTS on time
blanking            one blanked 256-sample block, one straddling two blocks    first rejected, second kept
watchdog            playback stops, CAP_WATCHDOG = 1,500                       ERR_CAP_WATCHDOG on time
reference           N = 8,192, slot strobe start, invalid pairs                8,192 REF samples exact
live retake         tap gap in the first shot                                  retaken, REF and OBS exact
abort               abort during an averaged capture                           no done or fail
fail restart        watchdog trips on each pair of the first word of an        ERR_CAP_WATCHDOG on time,
                    averaged capture, and a reference capture is started       1,024 REF samples exact
                    within two clocks of ``o_cap_busy`` falling
averaged stream     N = 4,096, L = 4, D = 11, fraction 0.6, ORx noise          alignment NMSE -66.7 dB
live stream         N = 2,048, D = 37, fraction 0.3                            alignment NMSE -71.5 dB
slip, sum           N = 1,024, L = 8, D unknown, ORx delay steps by one        2 kept, 4 slips, ERR_CAP_REJECTS
                    sample before repetition 2, limit 3
slip, REF           the same with D = 9 known and REF preloaded                2 kept, 4 slips, ERR_CAP_REJECTS
slip, steady        N = 2,048, L = 8, D = 14 known, delay 14.3                 all kept, 2,048 sums exact
noise gain          N = 1,024, L = 64, noise only, every check enabled,        all kept, gain 18.07 dB
                    gain within 0.5 dB of 18.06 dB
slip threshold      the stepped capture of slip, REF, with                     32,478: all kept,
                    CAP_SLIP_COHERENCE once just over and once just under the  31,699: 4 slips, ERR_CAP_REJECTS
                    coherence of the largest lag of the stepped repetitions
                    (32,020 to 32,156), in the same power of two as the
                    power of that lag
search budget       N = 8,192, L = 1, window 40 to 295, delay 217.3,           17,499 clocks (limit 15,000,
                    timed from i_align_start to the result                     failing), estimate 217.2998
half sample         N = 1,024, L = 8, delay 12.48 and 12.50, aligned on a      stored pattern, steady: all
                    first capture, then a second capture with that             kept, step: 4 slips,
                    alignment, steady or with a one-sample step before         ERR_CAP_REJECTS
                    repetition 2, CAP_SLIP_COHERENCE 0.125
live slip           N = 1,024, D = 37 known, limit 2, ORx at D + 0.3 and       steady and noise only: first
                    D + 0.7, then one sample late at D + 0.3 and early at      shot kept, REF and OBS exact;
                    D + 0.7, noise only, one sample late at D = 9 and at       late, early, D = 9 and the
                    D = 8, and a live shot steady or one sample late after     pattern step: 3 slips,
                    an averaged capture at 12.48 stored its pattern            ERR_CAP_REJECTS; D = 8: kept
reference chain     N = 1,024 on chain 1 after reset, after a tap gap, at a    1,024 REF samples exact
                    slot strobe and in a live shot, and on chain 0 after a
                    capture of chain 1, the other chain valid with its own
                    signal on every clock
identify again      N = 1,024, L = 8, delay 40.5, 40.3, 40.7 and 40.9 aligned  all kept
                    on a first capture, then a second capture with that
                    delay and ``known`` low
largest lag         delay 12.545 and 12.6 aligned on a first capture, then an  steady: all kept, late: 4
                    averaged capture (L = 8) or a live shot, steady or one     slips (live shot 3),
                    sample late, CAP_SLIP_COHERENCE 0.5                        ERR_CAP_REJECTS
slip stop           N = 1,024, live shot with D = 40 or 44 known, ended by     28 of 64 runs with a slip REF
                    the watchdog or an abort on each clock from one before     read outstanding and 2 with a
                    the first ORx word to two after it, at four slot phases,   request waiting when
                    then a second shot and a live stream, and a watchdog fail  ``o_cap_busy`` falls, second
                    on four pairs in mid shot                                  shot kept, REF, OBS and
                                                                               stream exact
slip, tones         N = 1,024, L = 4, D = 73 known, six tones through a PA     steady: all kept, Q(l) 0.924 :
                    with memory at a delay of 73, no ORx noise, steady or      1 : 0.939, step: 4 slips,
                    with a one-sample step before repetition 2, limit 3.       ERR_CAP_REJECTS
                    Over positions 1 to 6 of each word Q(-1) : Q(0) : Q(1)
                    would be 1.009 : 1 : 0.863
RAM wrapper         1,024 x 288 and 600 x 64 on macro models, 40,000 clocks    77,579 reads exact
==================  =========================================================  ==============================

The alignment cases run with ``make test-observation_align`` on the same
testbench. The first estimate is compared with the parabola of the model, and
the refined estimate with a model that shifts the capture through the Farrow
filter with its quantized fine taps. The refined estimate is also scored
against the true delay of the stimulus. The gain cases pass the stimulus through
``g0 x (1 - 0.12 |x|^2)`` with ``g0 = 0.55 exp(-2.2j)``, and the expected c,
Jmin and Jmax are computed in NumPy from the captured sums shifted by the
true delay.

==================  ======================================================  ================================
Case                Stimulus                                                Result
==================  ======================================================  ================================
search edges        window 20 to 43, delay 20, 43, 19 and 44                20.0002, 43.0000, two failures
fraction sweep      delay 31 + 0.05 k for k = 0 to 19, N = 1,024, L = 1     worst error 0.0009 (limit 0.005),
                                                                            model within 0.0001
gain                N = 4,096, L = 4, delay 23.37, threshold 0.05           c within 0.015 % (limit 0.2 %),
                                                                            Jmin 0.07 %, Jmax 0.74 %
                                                                            (limit 1 %)
gain, no extremes   the same with the threshold above every ``|yd|``        c as above, no extremes pulse
noise sweep         delay 31 + 0.05 k for k = 0 to 19, N = 8,192, L = 1,    worst error 0.0043 (limit 0.005),
                    ORx noise of 150 LSB rms                                model within 0.0002, 0.0100
                                                                            when refined over 1,024 samples
==================  ======================================================  ================================
