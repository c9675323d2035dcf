Correlator
==========

The correlator (``ozk_correlator``) builds the 32 GMP basis columns from the
reference stream in REF and accumulates the Gram matrix ``A = H^H H`` and the
right-hand side ``b = H^H r`` for the solver. ``r`` is read from a PLAY
buffer. It holds u* in identification and the scaled error written by the
tracking pass in tracking. Both memories are read through the background
client port ``CLIENT_CORR``, which is served only in slot 3, so the correlator
never takes a clock from the streaming clients of the ILC engine and the
observation unit. Results are converted to FP32 and written into the solver's
Gram store, one complex entry per clock.

The arithmetic runs on 64 complex multiply-accumulate lanes arranged as an
8 x 8 tile. A pass streams all N samples once and fills one 8 x 8 tile of
``A``. Ten passes cover the upper triangle of the 4 x 4 grid of tiles, and an
eleventh pass forms ``b``. Every column is scaled by a power of two taken from
the peak of the reference stream, which a peak pass measures before the tile
passes.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
``ozk_correlator``     pass sequence, readout, FP32 conversion, Gram store writes
``ozk_corr_reader``    capture memory client with a 4-word buffer per memory
``ozk_corr_basis``     magnitude, powers, tap line, the 32 scaled columns and the peak
``ozk_corr_scale``     column exponents from the peak
``ozk_corr_tile``      operand buses, 8 x 8 lanes and the readout multiplexer
``ozk_corr_lane``      one complex multiply-accumulate lane with split 48-bit sums
``ozk_cordic_mag``     magnitude, shared with the actuator
``ozk_fp_from_fixed``  conversion of a lane sum to FP32
=====================  ==========================================================

Basis columns
-------------

Coefficient ``j`` of the coefficient map names branch ``k`` and power ``p``.
With ``m_k`` and ``g_k`` the delay and lag of that branch, its column is

``h_j(n) = x(n - m_k) * |x(n - m_k - g_k)|^(2p) * 2^s_j``

where ``s_j`` is the column exponent of coefficient ``j`` (``o_col_shift[j]``,
see Column exponents). Sample indices
follow the capture, so ``x(0)`` is the first REF sample. The capture is
treated as one shot and not as a period of a cyclic signal. Samples before
index 0 are zero, which makes ``h_j(n)`` zero for ``n < m_k`` and drops the
power factor to zero for ``n < m_k + g_k`` when ``p > 0``. Each branch must
have ``m_k + g_k <= 15``.

The columns are computed in fixed point and are specified bit-exactly below.
All quantities are integers and ``>>`` is an arithmetic shift (floor).

#. ``mag(n)`` is the CORDIC magnitude of the interface specification (section
   "Magnitude"), the same value the actuator uses for its LUT address.
#. The magnitude is normalized to a 16-bit mantissa ``M`` with its top bit set
   and an exponent ``E``, so that ``mag / 32768 = M * 2^(E - 16)``. With
   ``z`` the number of leading zeros of ``mag`` as a 16-bit number,
   ``M = (mag << z) mod 65536`` and ``E = 1 - z``. A zero magnitude gives
   ``M = 0``.
#. Powers are formed by the product rule ``(Ma, Ea) * (Mb, Eb)``. With
   ``P = Ma * Mb``, the result is ``(P >> 16, Ea + Eb)`` if bit 31 of ``P`` is
   set, and ``((P >> 15) mod 65536, Ea + Eb - 1)`` otherwise.
#. Writing ``q_p`` for ``|x|^(2p)``, the products are ``q_1 = m * m``,
   ``q_2 = q_1 * q_1``, ``q_3 = q_2 * q_1``, ``q_4 = q_2 * q_2``,
   ``q_5 = q_4 * q_1``, ``q_6 = q_4 * q_2`` and ``q_7 = q_4 * q_3``, where
   ``m`` is the normalized magnitude. ``q_0`` is ``(32768, 1)``, which is 1.0.
#. Per component, ``P = x * M`` and ``t = E + s_j - 16``, with ``x`` the Q1.15
   sample ``x(n - m_k)`` and ``(M, E)`` the power ``q_p`` of sample
   ``n - m_k - g_k``.
#. The column value is ``floor(P * 2^t)`` saturated to [-32768, 32767]. It is
   a Q1.15 number.

The mantissa keeps 16 significant bits at every drive level, so a weak
high-order column loses no precision before it is scaled. Each power product
is truncated, and the CORDIC magnitude error is raised to the power ``2p``.
On the unit test signals the resulting Gram matrix differs from a float64
basis with exact magnitudes by about 2e-4 relative (see Verification).

``o_sat_count`` counts the samples of a run in which at least one column
value saturated. It is cleared at start and stops at 65535. The column
exponents keep every column inside its range, so the count reads zero unless the
datapath is faulty.

A coefficient that is disabled, or that names a branch of 12 or above, has a
zero column. Its row and column of ``A`` and its entry of ``b`` are therefore
zero, and its diagonal entry is written as N, the Gram value of a constant
full-scale column. The solver then finds a pivot of the usual size and
returns zero for that coefficient, and the condition estimate is not driven
by the unused column.

Column exponents
----------------

The exponents follow the signal, so every column uses most of its range at
any drive level and none can saturate. The peak pass records

``P = max_n max(mag(n), |I(n)|, |Q(n)|)``

over the N samples of REF. The components take part because the CORDIC
magnitude can fall an LSB below ``|I|`` or ``|Q|``, and the bound below needs
both. With ``b`` the position of the leading one of ``P`` (0 to 15) and ``k``
the five bits below it,

``w = 64 * (15 - b) - T[k]``, with ``T[k] = ceil(64 * log2(1 + (k + 1) / 32))``

is a lower bound of ``-64 * log2(P / 32768)``. For power ``p`` the exponent is

``e_p = min(127, floor((2p + 1) * w / 64))``

and coefficient ``j`` of power ``p`` takes ``s_j = e_p``. A zero peak gives
127 for every power. Since ``|h_j(n)| <= (P / 32768)^(2p+1) * 2^s_j < 1``,
no column value can saturate. The table and the floor lose at most
``0.06 * (2p + 1) + 1`` bits, so the peak magnitude of a column without lag
is at least 0.48 of full scale for p = 0 and 0.27 for p = 7.

=====================  ===========  ==================
Peak ``P``             ``e_0``      ``e_7``
=====================  ===========  ==================
65535                  -1           -15
32767                  0            0
23170 (-3 dB)          0            7
3277 (-20 dB)          3            49
1036 (-30 dB)          4            74
=====================  ===========  ==================

``ozk_corr_scale`` computes the exponents in five clocks after the peak pass,
one leading-one count, one subtraction, a constant multiply per power, the
floor and clamp, and a select per coefficient. ``o_col_shift`` holds them
until the next peak pass and is zero after reset. A Gram run always opens
with a peak pass. A run of the ``b`` pass alone uses the exponents of the
last Gram run, so ``A`` and ``b`` of one fit share them, and it runs its own
peak pass only when no exponents have been computed since reset. Software
does not see the exponents, because the solver removes them from theta.

Passes
------

A run is started with ``i_start`` and one or both of ``i_gram`` (the ten tile
passes) and ``i_rhs`` (the ``b`` pass). The configuration, N and the PLAY
buffer are latched on the start clock and held for the whole run. Passes run
in the order of the table, after the peak pass where one is due. A start with
neither pass set runs nothing and pulses ``o_done`` on the next clock.

=========  ======================  ======================  ========
Pass       Tile (R, C)             Entries written         Count
=========  ======================  ======================  ========
11         none (peak pass)        none                    0
0          (0, 0)                  ``A[i][j]``, i <= j     36
1, 2, 3    (0, 1), (0, 2), (0, 3)  ``A[i][j]``             64 each
4          (1, 1)                  ``A[i][j]``, i <= j     36
5, 6       (1, 2), (1, 3)          ``A[i][j]``             64 each
7          (2, 2)                  ``A[i][j]``, i <= j     36
8          (2, 3)                  ``A[i][j]``             64
9          (3, 3)                  ``A[i][j]``, i <= j     36
10         none                    ``b[j]``                32
=========  ======================  ======================  ========

In tile ``(R, C)`` lane ``(a, b)`` accumulates
``sum_n conj(h_i(n)) * h_j(n)`` with ``i = 8R + a`` and ``j = 8C + b``. In the
``b`` pass lane ``(a, b)`` with ``b < 4`` accumulates
``sum_n conj(h_i(n)) * r(n)`` with ``i = 8b + a``, and the other lanes are
idle. For this pass the first four lane columns take an 18-bit operand.

Each lane forms the four real products, then the real and imaginary sums, and
adds them into two 48-bit accumulators. The sums and the accumulators are
split into 24-bit halves. Each low half is added one clock ahead of its high
half and passes a registered carry to it, so no stage holds an add wider than
32 bits, and the high halves settle one clock after the last accumulate. The
first sample of a pass replaces the sum, so nothing is carried from one pass
to the next. A Gram sum of
8,192 samples needs 45 bits and a ``b`` sum 47 bits, so the sums are exact.

When the last sample of a pass has been accumulated, the entries are read out
one per clock through a two-stage multiplexer and converted by two
``ozk_fp_from_fixed`` units (round to nearest even). The column scaling is
left in the values. A Gram entry is the lane sum times ``2^-30``, which is
the sum of the products of the Q1.15 columns, and a ``b`` entry is the sum
times ``2^-31`` because PLAY samples are Q2.16. Entries are written at the
addresses of the Gram store map, ``i + j*(j+1)/2`` for ``A[i][j]`` and
``528 + j`` for ``b[j]``, column by column within a tile. Every address of
the chosen passes is written exactly once per run. Writes start only after
the pass that produced them has ended, and the next pass starts reading as
soon as the last entry has left the lanes.

Capture memory reads
--------------------

The reader requests REF words 0 to ``N/8 - 1`` in order and, in the ``b``
pass, the PLAY words of the same addresses. Each memory has a buffer of four
words, and a request is raised only when its word has a free place, so the
buffers never overflow. In the ``b`` pass the memory with fewer words
requested goes first, so REF and PLAY alternate. The request is held until
granted, as the client protocol requires, and a grant may come any number of
clocks later. When a buffer runs empty the basis pipeline takes no sample on
that clock and the lanes simply wait for it. No sample is lost or taken twice.

The basis and lanes consume one sample per clock. A Gram pass needs one REF
word every 8 clocks and slot 3 comes round every 4 clocks, so the pass keeps
its rate while the other background clients use at most every other turn on
REF. When both other background clients request REF on every turn, the
correlator gets one word in 12 clocks and the pass runs at two thirds of its
rate. The ``b`` pass needs two words every 8 clocks, so it keeps its rate only
while slot 3 is otherwise free.

Control
-------

``o_busy`` is high from the clock after an accepted start until the run ends.
A start while busy is ignored. ``o_pass_index`` shows the pass in progress
(0 to 10, or 11 for the peak pass). ``o_done`` is pulsed two clocks after the last Gram store write of
the run.

``i_abort`` ends a run at once. No further store write is made and
``o_done`` is not pulsed. A request that is waiting is held until its grant,
as the protocol requires, and its data are dropped. ``o_busy`` falls once no
read is outstanding and 33 more clocks have passed to empty the pipeline. The store contents are then
undefined, and the next start rebuilds everything it writes. An abort on the
clock of an accepted start, or while idle, has no effect.

Clock counts
------------

The counts below are measured in the unit test from the start clock to the
``o_done`` clock, with N = 8,192 and slot 3 always free.

======================================  ========
Run                                     Clocks
======================================  ========
peak pass, 10 Gram passes and ``b``     99,218
``b`` pass alone, after a Gram run      8,266
======================================  ========

A pass costs N clocks of samples plus about 80 clocks for the first words, the
pipeline and the readout. The peak pass costs N plus about 30 clocks.

Ports
-----

=================  ===  ================================  ========================================================
Port               Dir  Type                              Description
=================  ===  ================================  ========================================================
i_clk              in   logic                             clock
i_rst_n            in   logic                             synchronous reset, active low
i_start            in   logic                             start a run, one clock, ignored while busy
i_abort            in   logic                             end the run without done
i_gram             in   logic                             run the ten tile passes
i_rhs              in   logic                             run the ``b`` pass
i_rhs_mem          in   cap_mem_e                         PLAY buffer holding ``r`` (PLAY0 or PLAY1)
i_log2_n           in   [3:0]                             log2 N, 10 to 13
i_branch_cfg       in   branch_cfg_t [MAX_BRANCHES]       delay and lag per branch
i_coeff_map        in   coeff_map_t [COEFFS]              branch, power and enable per coefficient
o_busy             out  logic                             run in progress
o_done             out  logic                             run finished, one clock
o_pass_index       out  [CORR_PASS_W-1:0]                 pass in progress
o_sat_count        out  [CORR_SAT_COUNT_W-1:0]            samples with a saturated column in the last run
o_col_shift        out  col_shift_t [COEFFS]              column exponents ``s_j`` of the last peak pass
o_cap_req          out  cap_req_t                         capture memory client ``CLIENT_CORR``
i_cap_rsp          in   cap_rsp_t
o_gram_we          out  logic                             Gram store write
o_gram_addr        out  [GRAM_ADDR_W-1:0]                 Gram store address
o_gram_wdata       out  cfp32_t                           Gram store data
=================  ===  ================================  ========================================================

The store write port connects to ``i_gram_we``, ``i_gram_addr`` and
``i_gram_wdata`` of the solver, which must be idle during a run, and
``o_col_shift`` connects to the solver's ``i_col_shift``.

Verification
------------

The unit test (``make test-correlator_unit``) runs the correlator against a
behavioral capture memory whose slot 3 is given to the correlator with a
programmed probability each time it comes round, so grants arrive with random
delays. Expected values come from the fixed-point rules above as coded in the
reference model (``ozk_model.corr``), with exact integer sums, and every
written word and every column exponent is compared bit for bit. Each case
starts on the first clock after a reset, and a start with no pass set is
checked to give ``o_done`` on the next clock with no store write.

A second testbench drives ``ozk_corr_scale`` with every peak value from 0 to
65535 and compares all eight exponents with the model. The checker also
confirms over the same range that the rule keeps ``P^(2p+1) * 2^e_p`` below
full scale and within the loss bound given in Column exponents.

The four ``peak`` cases sweep a Gaussian signal clipped to an 8 dB crest
factor from a peak just below full scale down by 30 dB. In these cases the
test also requires that

* no column value saturates (in the model and in ``o_sat_count``),
* the largest I or Q value of every column without lag is at least 4,096,
* the Gram matrix, and each diagonal entry on its own, is within 1e-3
  relative error of a float64 basis built from the same CORDIC magnitudes.

The Gram error against that basis is reported for the other cases as well,
together with the error against a float64 basis with exact magnitudes, which
adds the CORDIC error raised to the power ``2p``.

==============  ======  ======  =========================================  ========  ========  ========  ========
Case            N       Grants  Content                                    Gram err  Diagonal  Exact     ``b`` err
==============  ======  ======  =========================================  ========  ========  ========  ========
mixed           1,024   50 %    all powers 0 to 7, delay plus lag of 15,   1.7e-4    4.6e-4    1.7e-4    4.1e-4
                                two disabled and one invalid coefficient,
                                a start while busy, PLAY1
rhs_low_drive   1,024   30 %    ``b`` pass only at 0.02 rms drive, PLAY0                                 2.0e-3
gram_abort      1,024   70 %    abort in pass 1, then a full Gram run      1.9e-4    3.7e-4    1.9e-4
reset_mid_run   2,048   100 %   reset in pass 1, then a full run           1.9e-4    4.2e-4    1.9e-4    3.6e-4
clocks_8192     8,192   100 %   full run, clock count                      2.0e-4    1.2e-3    1.9e-4    5.8e-4
rhs_8192        8,192   100 %   Gram run, then the ``b`` pass alone        1.8e-4    3.3e-4    1.8e-4    3.3e-4
peak_0db        1,024   60 %    clipped, peak at full scale                3.2e-5    2.1e-4    3.2e-5    1.1e-4
peak_10db       1,024   100 %   clipped, peak 10 dB below full scale       8.0e-5    4.6e-4    8.0e-5    2.5e-4
peak_20db       1,024   40 %    clipped, peak 20 dB below full scale       5.6e-5    3.4e-4    1.0e-4    3.3e-4
peak_30db       1,024   100 %   clipped, peak 30 dB below full scale       1.3e-4    3.9e-4    3.1e-4    4.6e-4
==============  ======  ======  =========================================  ========  ========  ========  ========

"Gram err" and "Diagonal" are taken against the basis with the same CORDIC
magnitudes, "Exact" and the ``b`` error against exact magnitudes. All ten cases are bit-exact, no
column saturates, no address is written twice, ``o_done`` follows the last
write by two clocks and the request protocol is checked on every clock.
The cases other than the sweep carry corner samples of magnitude up to 1.41
of full scale, so a single sample sets the exponents and columns of high
power keep fewer bits. In ``clocks_8192`` this gives a diagonal error of
1.2e-3 on a column of power 4.

With the earlier fixed exponent ``s_j = p`` the same model gives 219
saturated samples in ``peak_0db``, and at 10 dB back-off and below the
columns of power 7 fall to one LSB.

The assertions check that the word buffers never overflow or underflow, that
a request is held until its grant, that every lane accumulates exactly N
samples per pass, that the peak pass feeds no lane and that no store write
overlaps an accumulation.
