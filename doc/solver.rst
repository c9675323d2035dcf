Solver and LUT generator
========================

The solver (``ozk_solver``) turns the Gram matrix ``A = H^H H`` and the
right-hand side ``b = H^H r`` written by the correlator into the coefficient
set theta. It adds diagonal loading, factors ``A = L L^H`` in place by
Cholesky, solves by forward and back substitution and removes the column
scaling. In tracking it forms ``theta_live + mu * delta_theta``. The LUT
generator (``ozk_lut_gen``) then evaluates every branch polynomial at the 64
node amplitudes and writes the shadow LUTs. Both use a small FP32 library
(``ozk_fp_*``), and a sequential divider (``ozk_seq_div``) serves the few
control-rate quotients elsewhere in the block.

All solver arithmetic runs on one pipelined complex multiply-accumulate unit
(``ozk_fp_cmac``) and one reciprocal square root unit (``ozk_fp_rsqrt``).
The Gram store is one single-port RAM behind ``ozk_ram_sp``. Shared types
are in ``ozk_solver_pkg``.

===========================  ===============================================================================================
Module                       Function
===========================  ===============================================================================================
``ozk_solver``               Gram store, arithmetic units, result writes and ports
``ozk_solver_seq``           schedule registers, pending scale slots, one slot a clock to the multiply-accumulate unit
``ozk_solver_seq_factor``    schedule of the trace, loading, rows of U, pivots and condition estimate
``ozk_solver_seq_solve``     schedule of the substitutions, tracking update, norm check and theta output
``ozk_solver_factor``        loading, pivot check, pivot extremes and reciprocal table
``ozk_solver_substitution``  values of the substitutions waiting for their scale or step
``ozk_solver_check``         column exponents, unscaling of theta, estimate and norm status
``ozk_solver_theta``         live theta reads of the tracking update and the output index
===========================  ===============================================================================================

FP32 arithmetic
---------------

Every unit works on IEEE 754 binary32 words with these rules:

* Results are rounded to nearest, ties to even.
* Subnormal inputs are read as zero of the same sign, and a result whose
  rounded exponent falls below the normal range is flushed to zero of its
  sign.
* A result whose rounded exponent exceeds the normal range saturates to the
  largest finite magnitude (``0x7F7FFFFF`` with its sign). Infinity and NaN
  are never produced. An input with exponent field 255 is not supported.
* An exact zero sum is ``+0``, except that the sum of two negative zeros is
  ``-0``.

Within these rules every addition and multiplication is bit-exact with
``numpy.float32`` arithmetic. A complex product uses four real products and
two real sums, ``re = ar*br - ai*bi`` and ``im = ar*bi + ai*br``, each rounded.
A multiply-accumulate then adds the product to the accumulator in one more
rounded addition per component.

=====================  ==================  =======  =============================================
Unit                   Operation           Clocks   Note
=====================  ==================  =======  =============================================
``ozk_fp_add``         a + b               6        one result a clock
``ozk_fp_mul``         a * b               6        24x24 product in two 24x12 halves
``ozk_fp_cmp``         a ? b               1        ``-0`` equals ``+0``
``ozk_fp_cmac``        c +- a' * b'        18       ``a'``, ``b'`` optionally conjugated
``ozk_fp_from_fixed``  signed fixed to FP  5        WIDTH up to 64, exponent adjust input
``ozk_fp_to_fixed``    FP to signed fixed  4        WIDTH up to 31, saturation flag
``ozk_fp_rsqrt``       1 / sqrt(x)         50       one operand at a time, x positive
=====================  ==================  =======  =============================================

Multiply-accumulate unit
~~~~~~~~~~~~~~~~~~~~~~~~

``ozk_fp_cmac`` holds 32 complex accumulators. A term marked first adds its
product to the ``c`` operand presented with it. Any other term adds to the
accumulator named by its index. Every term writes its result back into that
accumulator, and a term marked last also presents the result at the output,
18 clocks after the term entered. The accumulator is read one clock before
the accumulate adder, so two terms on one index must enter at least 8 clocks
apart (``FP_CMAC_ACC_GAP``). The solver interleaves independent dot products
to meet this, and pads a round of terms only when fewer than 8 accumulators
are active.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``ozk_fp_rsqrt`` accepts a positive operand of at least ``2^-125``, so that
``x/2`` stays normal. It reads an 8-bit seed from a 256-entry table indexed by the
exponent LSB and the top seven fraction bits. The seed approximates
``1/sqrt(v)`` at the bin centre. Two Newton steps follow, each computed as
``y = y * (1.5 - (x/2) * (y * y))`` with every operation rounded in FP32 and
``x/2`` formed by an exponent decrement. The table is generated by
``scripts/gen_rsqrt_seed.py``.

Conversions
~~~~~~~~~~~

``ozk_fp_from_fixed`` converts a signed ``WIDTH``-bit number with ``FRAC``
fraction bits and multiplies it by ``2^i_scale``, rounding to nearest even.
``ozk_fp_to_fixed`` converts to a signed ``WIDTH``-bit number with ``FRAC``
fraction bits, rounds to nearest even and saturates to the signed range.
``o_saturated`` is set for every saturated result. Zero converts to zero.

Gram store
----------

The store holds 560 complex FP32 words of 64 bits, the real part in bits 63
to 32 and the imaginary part in bits 31 to 0 (``cfp32_t``). The upper
triangle of ``A`` is kept in packed column order, followed by ``b``.

=====================  ===========================  ==================
Element                Address                      Range
=====================  ===========================  ==================
``A[i][j]``, i <= j    ``i + j*(j+1)/2``            0 to 527
``b[j]``               ``528 + j``                  528 to 559
=====================  ===========================  ==================

Indices run from 0 to 31 and are the coefficient numbers of the coefficient
map. The correlator writes the store through ``i_gram_we`` while the solver
is idle. A solve overwrites the store with its working values, so every
solve needs a freshly written store. After a solve, address ``i + j*(j+1)/2``
with ``i < j`` holds ``conj(L[j][i])``, the diagonal address of ``j`` holds
the pivot ``d_j`` in its real part and ``1/sqrt(d_j)`` in its imaginary part,
and ``528 + j`` holds ``theta[j]``. The store can be read while the solver is
idle (``i_gram_rd``), with data one clock later.

Algorithm
---------

Loading
~~~~~~~

The trace ``t`` is the sum of the real parts of the 32 diagonal entries,
added in index order starting from zero. The loading is
``delta = (loading * t) * 2^-5``, one rounded product followed by an exact
exponent adjust. ``delta`` is added to the real part of every diagonal entry
as the entry is first read by the factorization.

Factorization
~~~~~~~~~~~~~

The store holds ``U = L^H`` in its upper triangle. Row ``j`` of ``U`` is
computed from column ``j`` of the loaded matrix:

#. ``v_i = A[j][i] - sum_k conj(U[k][j]) * U[k][i]`` for ``i = j`` to 31,
   with the sum over ``k = 0`` to ``j-1`` in increasing order and
   ``A[j][j]`` already loaded. All ``v_i`` of the row are accumulated
   together, one term of every ``i`` per round.
#. The pivot is ``d_j = re(v_j)``. If ``d_j`` is zero or negative the solve
   fails with ``ERR_PIVOT``.
#. ``r_j = rsqrt(d_j)``, and ``U[j][i] = v_i * r_j`` for ``i > j``, a
   complex by real product rounded per component.

Condition estimate
~~~~~~~~~~~~~~~~~~

The estimate is computed on the pivots ``d_j = L_jj^2``:

``cond = d_max / d_min = (max L_jj / min L_jj)^2``

It is evaluated as ``(d_max * r) * r`` with ``r = rsqrt(d_min)``, two rounded
products, where ``d_min`` is the first smallest pivot. The solve fails with
``ERR_CONDITION`` when ``cond > cond_limit``.

The estimate runs below the true 2-norm condition number of the stored
matrix, by 2 to 52 times on the matrices of the unit test, so
``SOLVER_COND_LIMIT`` is given in the estimate's own units and not in those
of the condition number. Note that the gap depends on the basis and on the
column scaling (see Verification).

The loading bounds the estimate. In exact arithmetic no pivot falls below
``delta`` or exceeds the largest loaded diagonal entry ``a_max + delta``, so
the estimate stays below ``(a_max + delta) / delta``, about ``1/loading``
times the ratio of the largest diagonal entry to their mean. A matrix of rank
one (a single tone) reaches this bound, and good GMP fits come within a
factor of two of it, so the check can only tell the two apart by a small
margin. The estimates of the solves in the top-level tests were measured
with ``make solver-stores``, at the loading the tests program and at the
reset loading of 1e-6:

=========================  ===========  ============  ============
Test                       ``s_j``      Loading 1e-5  Loading 1e-6
=========================  ===========  ============  ============
``identify_peak_full``     0            1.85e5        8.87e5
``identify_peak_backoff``  3 to 16      2.46e5        1.24e6
``identify_linear``        0 to 4       2.74e5        1.41e6
``identify_clocks``        0 to 3       3.73e5        2.00e6
``track_drift``, 7 solves  0 to 4       2.74e5        1.41e6
``identify_narrowband``    1 to 9       2.51e5        2.56e6
=========================  ===========  ============  ============

The first five rows are good fits, and the last is the tone of
``identify_narrowband``. The reset limit of 2.25e6 lies between them at the
reset loading, 13 % above the largest good fit and 12 % below the tone. At
a loading of 1e-5 the tone falls among the good fits, and no limit separates
them. In the basis of the unit test the tone reaches only 1.53e6, which the
reset limit accepts (see Verification).

Substitution
~~~~~~~~~~~~

Forward substitution solves ``L y = b`` column by column. For ``k = 0`` to
31, ``y_k = v_k * r_k`` and then ``v_i = v_i - conj(U[k][i]) * y_k`` for every
``i > k``, where ``v_i`` starts at ``b_i``. Back substitution solves
``L^H x = y`` the same way from ``k = 31`` down to 0, with
``x_k = v_k * r_k`` and ``v_i = v_i - U[i][k] * x_k`` for every ``i < k``.

Column scaling and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The correlator scales basis column ``j`` by ``2^s_j`` and passes the
exponents on its ``o_col_shift`` port to ``i_col_shift``. They come from the
peak of the reference stream and range from -15 to 127. Because they bring
the peak of every column close to full scale, the diagonal entries of the
stored matrix are of similar size, and the loading and the condition estimate
refer to this balanced basis. The solution is ``theta[j] = x_j * 2^s_j``, an
exponent adjust that is exact while the result stays in the normal range and
otherwise saturates or flushes to zero under the FP32 rules. In
identification theta is the result. In tracking the result is
``theta_live[j] + (delta_theta[j] * mu)``, where ``theta_live`` is read from
the bank manager and the product is rounded per component before the sum.

Norm check
~~~~~~~~~~

The norm is taken in the balanced basis. Each coefficient of the result that
would be written (after the tracking update) is brought back by its column
exponent, ``w_j = theta[j] * 2^-s_j``, an exponent adjust of each component
under the FP32 rules. In identification ``w_j`` equals ``x_j`` unless the
unscaling saturated or flushed. ``||w||^2`` is the sum of ``re^2 + im^2`` over
the 32 words in index order, each term formed as ``re*re + im*im`` with both
products and the sum rounded. The solve fails with ``ERR_NORM`` when the norm
exceeds ``norm_limit``. Theta is written to the bank manager only after this
check passes, in index order, one word per grant.

Every column of the balanced basis peaks near full scale, so ``|w_j|`` is
close to the magnitude that coefficient ``j`` adds to the output at the
reference peak, in units of full scale. A good fit gives a norm near the
square of its output peak whatever its exponents, while the norm of the same
set in actuator units grows with ``2^(2 s_j)`` as the drive falls. Note that
the norm of a given fit also falls with the square of the peak, so at low
drive the check refuses a noise fit only when its terms are large against
full scale.

The norms of the solves in the top-level tests, measured with ``make
solver-stores``, compare as follows with the reset limit of 64:

=========================  ==================  ==============
Test                       ``||theta||^2``     ``||w||^2``
=========================  ==================  ==============
``identify_peak_full``     1.09                1.09
``identify_peak_backoff``  2.87e4              0.0127
``identify_linear``        2.36                0.989
``identify_clocks``        1.85                0.824
``track_drift``, 7 solves  2.40 to 4.47        0.990 to 1.14
``identify_narrowband``    6,825               0.0747
=========================  ==================  ==============

The noise-fit cases of the unit test (see Verification) fit noise of 0.1
along the weak directions of a narrowband basis and reach 81 and 136, which
the reset limit refuses.

Schedule
--------

Every clock the schedule issues at most one slot to the multiply-accumulate
unit. A slot reads at most one word of the store. The read data is registered
and the slot enters the unit two clocks after its read, so the RAM access
time has a stage of its own. Results that go back into the store
are written on the clock they leave the unit, and a read that would collide
with such a write waits one clock. The RAM port therefore never needs a
second access in one clock.

The factorization of row ``j`` issues ``j + 1`` rounds, the loaded entry
first and then one round per earlier row ``k``. A round gives every output
``i = j`` to 31 one term, so terms of one output are ``32 - j`` clocks apart.
Rounds shorter than 8 slots are padded with idle slots to meet the
accumulator gap, which costs about 840 clocks over the last seven rows. The
first read of each round (``U[k][j]``) also supplies the conjugated operand of
the other outputs of that round. The pivot result starts the reciprocal
square root as soon as it leaves the unit. The other outputs are written
unscaled, then read back and multiplied by ``r_j`` once it is known.

The substitutions keep ``v`` in the accumulators. Each step waits for one
output, scales it by ``r_k`` in one slot, and then issues one update per
remaining output in address order, so each step costs about two unit
latencies plus the updates. The trace and the norm are single sums and issue
one term every 8 clocks. Each norm term follows a slot of its own that only
reads ``theta[j]`` and loads the held operand register with ``w_j``, so the
exponent adjust has a stage between the read register and the unit. Both
operands of the term then come from that register.

The clock counts below were measured from ``i_start`` to ``o_done`` in the
unit test with the bank manager ports granting at random half of the time.

=======================  ===========  ========
Phase                    Identify     Track
=======================  ===========  ========
trace and loading        289          289
factorization            9,974        9,974
condition estimate       41           41
forward substitution     1,376        1,376
back substitution        1,407        1,407
tracking update          none         247
norm                     271          271
theta output             103          98
total                    13,463       13,705
=======================  ===========  ========

The LUT generator reads theta in about 100 clocks and then needs, per branch,
one clock per power and per coefficient to build its step list and
``64 * steps`` clocks to evaluate, where ``steps`` is the number of
coefficients of the branch plus the number of absent powers below its
highest power. For the 32 coefficients of the test basis (12 branches,
powers up to 4) it takes 2,340 clocks, so a solve and the LUT generation
finish within 16,043 clocks against the limit of 35,000.

Failures
--------

A failure ends the solve at the step that detects it. ``o_fail`` is pulsed
with ``o_err`` once the arithmetic units are empty, and no theta word is
written.

=================  ==============================================  ===============================
Code               Condition                                       ``o_cond_estimate``
=================  ==============================================  ===============================
``ERR_PIVOT``      ``d_j <= 0`` for some ``j``                     zero
``ERR_CONDITION``  ``cond > cond_limit``                           the estimate
``ERR_NORM``       ``||w||^2 > norm_limit``                        the estimate
=================  ==============================================  ===============================

``o_cond_estimate`` and ``o_theta_norm`` are cleared at ``i_start`` and
updated as each value is computed. They hold until the next start.

Solver ports
------------

=====================  =====  ================  ===================================================
Port                   Dir    Type              Description
=====================  =====  ================  ===================================================
i_clk                  in     1                 clock
i_rst_n                in     1                 synchronous reset, active low
i_start                in     1                 start a solve, one clock, ignored while busy
i_mode                 in     solve_mode_e      identify or track, latched at start
i_cfg                  in     solver_cfg_t      loading, limits and mu, latched at start
i_col_shift            in     32 x col_shift_t  column exponents ``s_j`` from the correlator, latched at start
o_busy                 out    1                 solve in progress
o_done                 out    1                 solve finished and theta written, one clock
o_fail                 out    1                 solve failed, one clock
o_err                  out    err_e             failure code, valid with ``o_fail``
o_cond_estimate        out    fp32_t            condition estimate of the last solve
o_theta_norm           out    fp32_t            balanced norm ``||w||^2`` of the last solve
i_gram_we              in     1                 Gram store write, idle only
i_gram_rd              in     1                 Gram store read, idle only
i_gram_addr            in     GRAM_ADDR_W       Gram store address
i_gram_wdata           in     cfp32_t           write data
o_gram_rd_valid        out    1                 read data valid, the clock after ``i_gram_rd``
o_gram_rd_data         out    cfp32_t           read data
o_theta_rd_req         out    1                 live theta read, held until granted
o_theta_rd_index       out    COEFF_W           coefficient index
i_theta_rd_gnt         in     1                 read request taken
i_theta_rd_valid       in     1                 read data valid
i_theta_rd_data        in     cfp32_t           live theta word
o_theta_wr_valid       out    1                 theta write, held until granted
o_theta_wr_index       out    COEFF_W           coefficient index
o_theta_wr_data        out    cfp32_t           theta word
i_theta_wr_gnt         in     1                 write taken
=====================  =====  ================  ===================================================

At most one live theta read is outstanding, and its data may return any
number of clocks after the grant. A Gram store access while the solver is
busy is ignored and flagged by an assertion.

LUT generator
-------------

The generator first reads the 32 theta words through its theta read port
into a local copy. For every branch ``k`` below ``BRANCHES`` and every node
``i`` it then evaluates

``LUT_k(r) = sum_j theta[j] * r^(2 p_j)`` at ``r = i/64``,

over the coefficients ``j`` whose map entry is enabled and names branch ``k``
and power ``p_j``. The evaluation follows Horner's rule in FP32 from the
highest power present down to power 0. At each power ``p`` the first step
is ``acc = acc * r^2 + c``, where ``c`` is the first coefficient at ``p`` in
index order, or zero when no coefficient has power ``p``. Each further
coefficient at the same power is added with ``acc = acc * 1 + c``. The
accumulator starts at zero, ``r^2 = i^2 / 4096`` is exact in FP32, and each
step rounds the product and the sum separately per component. A branch with
no coefficient gives zero at every node.

Each value is converted to Q3.13 with ``ozk_fp_to_fixed`` (round to nearest
even, saturation to [-32768, 32767] per component). ``o_sat_count`` counts
the entries with at least one saturated component. It is cleared at start.

Writes leave on ``o_lut_wr`` at one entry per clock in bursts of 16 nodes,
branch by branch in increasing order and node by node in increasing order.
Every branch below ``BRANCHES`` is written once (768 entries for the Macro
build, 64 for Small-cell). The ``bank`` field carries ``i_bank``. The bank
manager must accept every write, because the generator has no backpressure.

LUT generator ports
~~~~~~~~~~~~~~~~~~~

Parameter ``BRANCHES`` is 12 or 1.

=====================  =====  ===================  ============================================
Port                   Dir    Type                 Description
=====================  =====  ===================  ============================================
i_clk                  in     1                    clock
i_rst_n                in     1                    synchronous reset, active low
i_start                in     1                    start, one clock, ignored while busy
i_bank                 in     1                    bank written, latched at start
i_coeff_map            in     32 x coeff_map_t     coefficient map, latched at start
o_busy                 out    1                    generation in progress
o_done                 out    1                    last entry written, one clock
o_sat_count            out    16                   saturated entries of the last run
o_theta_rd_req         out    1                    theta read, held until granted
o_theta_rd_index       out    COEFF_W              coefficient index
i_theta_rd_gnt         in     1                    read request taken
i_theta_rd_valid       in     1                    read data valid
i_theta_rd_data        in     cfp32_t              theta word
o_lut_wr               out    lut_write_t          shadow LUT write stream
=====================  =====  ===================  ============================================

Sequential divider
------------------

``ozk_seq_div`` is an unsigned restoring divider with parameters ``NUM_W``
(dividend and quotient) and ``DEN_W`` (divisor and remainder). It produces
one quotient bit a clock, so ``o_done`` is pulsed ``NUM_W + 1`` clocks after
``i_start``. The quotient and remainder then hold until the next start. A
zero divisor sets ``o_div_by_zero`` and gives an all-ones quotient. Each
clock holds one ``DEN_W + 1``-bit subtraction and a 2:1 multiplexer, so
``DEN_W`` should stay below 32.

=================  =====  =========  ======================================
Port               Dir    Width      Description
=================  =====  =========  ======================================
i_clk              in     1          clock
i_rst_n            in     1          synchronous reset, active low
i_start            in     1          start, one clock, ignored while busy
i_dividend         in     NUM_W      dividend, sampled at start
i_divisor          in     DEN_W      divisor, sampled at start
o_busy             out    1          division in progress
o_done             out    1          result ready, one clock
o_quotient         out    NUM_W      quotient
o_remainder        out    DEN_W      remainder
o_div_by_zero      out    1          divisor was zero
=================  =====  =========  ======================================

FP32 library ports
------------------

Every unit has ``i_clk``, ``i_rst_n``, ``i_valid`` and ``o_valid``. Only the
valid pipeline is reset. Operands and results are ``fp32_t`` unless stated.

=====================  ===================================================================
Unit                   Other ports
=====================  ===================================================================
``ozk_fp_add``         ``i_a``, ``i_b``, ``o_sum``
``ozk_fp_mul``         ``i_a``, ``i_b``, ``o_product``
``ozk_fp_cmp``         ``i_a``, ``i_b``, ``o_less``, ``o_equal``, ``o_greater``
``ozk_fp_from_fixed``  ``i_data`` (signed WIDTH), ``i_scale`` (signed 8), ``o_data``
``ozk_fp_to_fixed``    ``i_data``, ``o_data`` (signed WIDTH), ``o_saturated``
``ozk_fp_rsqrt``       ``i_data``, ``o_ready``, ``o_data``
``ozk_fp_cmac``        ``i_first``, ``i_last``, ``i_index``, ``i_tag``, ``i_a``, ``i_b``,
                       ``i_c`` (``cfp32_t``), ``i_conj_a``, ``i_conj_b``, ``i_negate``,
                       ``o_index``, ``o_tag``, ``o_result`` (``cfp32_t``), ``o_active``
=====================  ===================================================================

``ozk_fp_cmac`` has parameters ``INDEX_W`` (accumulators ``2^INDEX_W``) and
``TAG_W``. Its ``o_valid`` is raised only for terms marked last, and
``o_active`` is high while any term is in flight.

Verification
------------

The unit tests compare every result bit for bit with the NumPy ``float32``
models of the reference model (``ozk_model.fp32`` and ``ozk_model.solver``),
which follow the operation order given above. The solver is also compared
with a float64 Cholesky solve of the same stored system and with NumPy least
squares on the basis itself. They run with
``make test-fp_unit``, ``make test-solver_unit`` and ``make test-lut_gen_unit``.

=================  ===========================================================================
Test               Content
=================  ===========================================================================
fp_unit            4,006 sums, 8,006 products, 4,006 comparisons, 4,000 conversions each way,
                   1,000 reciprocal square roots, 1,312 multiply-accumulate chains over 8
                   interleaved accumulators, 201 divisions, latencies checked
solver_unit        17 Gram matrices from random, narrowband and single-tone GMP bases, identify
                   and track, the three failure codes, column exponents from the correlator's
                   peak rule up to 44, fits at 20 and 30 dB back-off, two noise fits that must
                   fail the norm check, random grants on the theta ports, a reset in the middle
                   of a factorization followed by a store write on the first clock
lut_gen_unit       3 coefficient maps (test basis, mixed with repeated powers, gaps, invalid
                   branches and saturation, all disabled) for 12 and 1 branches, a reset in the
                   middle of a run followed by a start on the first clock
=================  ===========================================================================

The expected outcome of every case (result code, estimate, norm and theta)
comes from the FP32 model, and the case generator stops if the model gives
another code than a case requires. The relative error is taken as
``||theta - theta_64|| / ||theta_64||`` against the float64 solve of the
stored FP32 system with the same loading, and likewise against NumPy least
squares on the scaled basis, with the exponents removed afterwards. "True
cond" is the 2-norm condition number of the loaded stored matrix. Every case
takes its exponents from the correlator's peak rule and runs at the reset
values of the solver registers unless a limit or loading is named.

=========================  =========  ========  =========  =====  ==========  ========
Case                       Result     Estimate  True cond  Ratio  Error       Least sq
=========================  =========  ========  =========  =====  ==========  ========
random                     pass       8.15e4    7.89e5     9.7    2.4e-3      1.1e-2
random, track              pass       8.15e4    7.89e5     9.7    5.1e-4
random, full scale         pass       1.21e3    2.96e3     2.5    3.4e-6      8.7e-2
narrowband                 pass       7.01e5    3.66e7     52.3   5.8e-1      1.0
narrowband, limit 1e5      CONDITION  7.01e5    3.66e7     52.3
low drive                  pass       1.58e5    9.55e5     6.0    7.5e-3      3.5e-1
norm limit 1e-3            NORM       1.26e5    6.82e5     5.4
indefinite                 PIVOT
zero column                PIVOT
duplicate column           pass       1.40e4    3.11e4     2.2    9.8e-5
peak, -1 dB                pass       9.15e4    1.14e6     12.4   5.1e-4      1.3e-2
peak, -30 dB               pass       1.41e5    7.41e5     5.3    9.5e-4      1.2e-1
peak, -30 dB, noisy        pass       1.02e5    5.79e5     5.7    1.3e-1      1.9e-1
peak, -20 dB, noisy        pass       2.06e5    6.89e5     3.3    4.1e-1      4.3e-1
tone                       pass       1.53e6    4.88e7     31.8   8.2e-1      1.4
noise fit, -1 dB           NORM       9.85e5    4.22e7     42.8
noise fit, -20 dB          NORM       1.24e6    4.07e7     32.8
=========================  =========  ========  =========  =====  ==========  ========

A successful solve must stay within ``32 * 2^-24 * cond`` of the float64
solve and within ``cond * (loading + 34 * 2^-24)`` of least squares, a
first-order bound for the loading and the rounding of ``A``, ``b`` and the
solve. Every case does. The least-squares figures of the narrowband and tone
cases only meet this bound because the bound exceeds 1. The "random, full
scale" case carries a loading of 1e-3, which accounts for its 9 % difference
from least squares. In the ``peak, -30 dB`` case each true coefficient is
multiplied by ``2^s_j`` so that every column contributes at that drive. In
the noisy cases at -20 and -30 dB the weak high-power columns fit the noise.
Their errors are taken on theta in actuator units, where those columns carry
weights of up to ``2^44``, and their balanced norms of 1.7e-2 and 4.1e-3 pass
the norm check. The two noise fits add noise of 0.1 to a narrowband fit with
the condition limit raised to 1e12, and both fail with ``ERR_NORM``.

The estimate runs 2 to 52 times below the true condition number over these
cases, well short of the two to three orders of magnitude once assumed. The
narrowband case passes the reset limit of 2.25e6 with an error of 58 %, and
the tone with 82 %. Good fits in this basis stay below 2.1e5, so a limit
near 5e5 would refuse both here, but in the basis of the top-level tests good
fits reach 2.0e6 at the same loading (see Condition estimate).

The LUT entries of the unit test are within 0.5 LSB of a float64 evaluation.

