Bin fitter
==========

The bin fitter (``ozk_bin_fit``) computes the LUT of the Small-cell build,
where it takes the place of the correlator, the solver and the LUT generator.
The Small-cell actuator has one memoryless branch, so its output is
``x * G(|x|)`` with ``G`` interpolated from 64 complex Q3.13 nodes exactly as
in the Macro branches. The unit reads two capture memories through one
background client port, sorts every sample into the two nodes that the
actuator would interpolate between, and solves each node on its own with the
sequential divider. The result is written into the shadow bank through the
bank manager's job LUT write stream.

A job is started in one of two modes. A fit follows the ILC iterations and
sets every node from yd in REF and u* in a PLAY buffer. It also writes a
64-entry table of the amplifier's AM/AM slope into the shadow bank beside the
LUT. A tracking run starts from the live LUT and moves each node by a step
scaled with the live bank's slope towards the error measured on a live
capture, and it copies that slope table into the shadow bank with the
candidate. The slope table is thus part of the coefficient set of a bank.

===================  =========================================================
Module               Function
===================  =========================================================
``ozk_bin_fit``      job sequence, node table, neighbour fill, LUT write,
                     slope pass with its ``ozk_seq_div`` divider
``ozk_bin_slope``    slope tables of every chain and bank, their valid flags
``ozk_bin_fetch``    capture memory client and two-word-pair buffer
``ozk_bin_acc``      magnitude, weighting and node sums in two one-port RAMs
``ozk_bin_node``     node solver with two ``ozk_seq_div`` dividers
===================  =========================================================

Fit
---

For every sample ``n`` of the N samples, yd(n) is the REF sample (Q1.15) and
u*(n) the PLAY sample (Q2.16). The magnitude ``m`` of yd(n) comes from
``ozk_cordic_mag``, the same CORDIC as in the actuator. With
``idx = m >> 9`` and ``f = m & 511`` the sample adds to node ``idx`` with the
weight ``512 - f`` and to node ``idx + 1`` with the weight ``f``. A sample
with ``idx >= 63`` adds to node 63 alone with the weight 512, because the
actuator holds node 63 there. Per node the unit forms the integer sums

* ``A_i = sum w_i(n) * u*(n) * conj(yd(n))``, complex,
* ``B_i = sum w_i(n) * |yd(n)|^2``,

exactly, with no rounding, in 58-bit accumulators. The products are
``uI yI + uQ yQ``, ``uQ yI - uI yQ`` and ``yI^2 + yQ^2``. The weighted terms are
formed as ``f * t`` and ``(t << 9) - f * t``, so one weight multiply serves
both nodes.

A node is filled when ``B_i >= 2^27``, the weight of one full sample at the
amplitude of node 1. The gain of a filled node is

``G_i = A_i * 2^12 / B_i``

in Q3.13, computed per component as follows.

#. ``s = max(0, bitlen(B_i) - 24)``, ``D = B_i >> s``.
#. ``M = min(2^42 - 1, (|A| << 13) >> s)``.
#. ``q = floor(M / D)`` from ``ozk_seq_div`` (42-bit dividend, 24-bit
   divisor).
#. ``g = min(32767, (q + 1) >> 1)``, negated when ``A < 0``.

A component that reaches the limit saturates, and ``o_sat_count`` counts the
nodes with at least one saturated component. An empty node takes the value
of the nearest filled node. When a filled node lies at the same distance
below and above, the lower one is used. A fit in which no node is filled
fails with ``ERR_PIVOT`` and writes nothing.

Slope table
~~~~~~~~~~~

The written LUT also gives the amplifier's AM/AM characteristic, since
``|u*| = |G_i| * i/64`` at the amplitude ``|yd| = i/64`` of node ``i``. The
unit stores the slope ``d|yd|/d|u*|`` of each segment between neighbouring
nodes, taken with the CORDIC magnitude ``|G_i|`` of each written entry. The
rise of ``|u*|`` over one node spacing, in Q3.13, is

* ``D_i = (i + 1) * |G_(i+1)| - i * |G_i|`` for ``i`` from 0 to 62,
* ``D_63 = D_62``,

clamped to [2048, 32767], that is 0.25 to 4.0. The slope is its rounded
reciprocal

``P_i = min(32767, (floor(2^27 / D_i) + 1) >> 1)``

in Q3.13, so it also lies between 0.25 and 4.0. The segments are written
into the table of the shadow bank in node order during the LUT write, and
then each one is read back, divided by a 28-bit ``ozk_seq_div`` and
overwritten with ``P_i``. The second pass takes 32 clocks a node.

Tracking
--------

The tracking update is the predistortion LMS (PLMS) step of "Memoryless
Polynomial Adaptive Predistortion" (section 3, equation 13), applied to each
LUT node as to a coefficient of its own. It reads x from REF and the
ILC tracking pass output ``gamma * e`` (with ``e = x - y_norm``) from the
named PLAY buffer, so the sums are formed by the same datapath as in a fit,
with the error in place of u* and x in place of yd. Samples with a magnitude
below ``i_amp_threshold`` are left out, because their phase carries little
information at the observation SNR. The few samples that the tracking pass
leaves out at the ends of a live capture carry a zero error but still count
in ``B_i``. A node with ``B_i >= 2^27`` is updated as

``G_i = sat16(L_i + mu * P_i * r_i)``

where ``L_i`` is the live entry and ``r_i = A_i * 2^16 / B_i`` is the
complex error ratio of the node in Q1.17, formed by the node solver as in a
fit but with 17 fraction bits and a limit of 131071. The products are
rounded as follows.

#. ``t = sat18((r * P_i + 2^12) >> 13)``, Q1.17.
#. ``d = (t * mu + 2^19) >> 20``, Q3.13.
#. ``G = sat16(L + d)``. A saturated node is counted.

A node below the fill limit keeps its live value. As in the paper, the
gradient is scaled by the slope of the amplifier characteristic at the node,
so the step shrinks where the amplifier compresses and the update does not
over-correct there. The lower clamp of the slope at 0.25 keeps a bin in hard
compression moving at a quarter of the plain LMS step.
``mu`` arrives as FP32 (``solver_cfg_t.mu``) and is converted to Q2.16 with
``ozk_fp_to_fixed`` at the start of every job. It should lie between 0 and 1.

The live entries are read through the actuator LUT read port of the chain,
one node per grant in node order, while the samples are summed. Reading the
actuator's LUT, rather than keeping a copy, makes tracking start from the
set that is actually live. The slope ``P_i`` of each node is read from the
live bank's table as the node is solved and written into the shadow bank's
table on the next clock, so the candidate carries the table that built it.
A tracking run whose live bank has no complete slope table fails at once
with ``ERR_NO_ALIGNMENT``. The sequencer already refuses such a TRACK at its
start, so this failure is not seen at the top level. A run in which no node
passes the fill limit fails with ``ERR_PIVOT``. The candidate is written into
the shadow bank like any other set and is verified by the sequencer before
it is committed.

Slope tables
------------

``ozk_bin_slope`` holds one table per chain and bank, each in its own
one-port RAM of 64 words of 16 bits. The bin fitter only uses the two banks
of its job's chain, whose shadow bank belongs to the job and whose live bank
APB cannot write, so an APB write never meets a job access. APB writes are
registered and reach the RAM on the clock after the access. APB reads are
refused while the bin fitter runs. Read data is on
``o_rdata`` on the clock after the read, from the table read last.

A flag per bank (``o_valid``) tells whether the table is complete. It is
cleared by the first slope write of a job into the bank and set when that
job completes (``i_job_complete``), so an IDENTIFY or TRACK that ends early
leaves the shadow bank invalid and the live bank untouched. Commit and
rollback do not change it, because the table follows its bank.

An APB load of a table is open from the first APB slope write into the
shadow bank, or from the clock the bank status first shows the shadow bank
owned by APB after a LUT or theta write, until a job owns the bank, the
shadow bank changes or the bank is emptied. Opening a load clears the flag,
and the flag is set by the write that completes all 64 nodes of the load.
``CH_CTRL.DISCARD`` clears the flag of the shadow bank and a datapath
configuration write clears both flags of the chain. Reset clears every
flag.

=================  ===  ========================  ==============================================
Port               Dir  Type                      Description
=================  ===  ========================  ==============================================
i_job_en           in   logic                     bin fitter access
i_job_we           in   logic                     bin fitter write
i_job_chain        in   [CHAIN_W-1:0]             chain of the access
i_job_bank         in   logic                     bank of the access
i_job_node         in   [NODE_W-1:0]              node of the access
i_job_wdata        in   [BIN_SLOPE_W-1:0]         slope written
i_job_complete     in   logic                     the job's table is complete, one clock
o_rdata            out  [BIN_SLOPE_W-1:0]         slope, the clock after a read
i_apb_rd           in   logic                     APB read, only while the bin fitter is idle
i_apb_wr           in   logic                     APB write into the shadow bank
i_apb_chain        in   [CHAIN_W-1:0]             chain of the APB access
i_apb_bank         in   logic                     bank of the APB access
i_apb_node         in   [NODE_W-1:0]              node of the APB access
i_apb_wdata        in   [BIN_SLOPE_W-1:0]         slope written over APB
i_bank_status      in   CHAINS x bank_status_t    shadow bank and owners from the bank manager
i_discard          in   logic                     ``CH_CTRL.DISCARD`` of ``i_config_chain``
i_config_clear     in   logic                     datapath configuration write
i_config_chain     in   [CHAIN_W-1:0]             chain of the discard or configuration write
o_valid            out  CHAINS x 2                complete table per chain and bank
=================  ===  ========================  ==============================================

Number formats
--------------

=======================  =========  ============================================
Quantity                 Format     Note
=======================  =========  ============================================
yd, x                    Q1.15      REF samples
u*, gamma * e            Q2.16      PLAY samples
node weight              Q1.9       ``512 - f`` and ``f``
``A_i``, ``B_i``         58 bits    exact integer sums, signed
G, live entry            Q3.13      saturated per component
error ratio ``r_i``      Q1.17      symmetric limit 131071
segment ``D_i``          Q3.13      unsigned, 2048 to 32767
slope ``P_i``            Q3.13      unsigned, 2048 to 32767
mu                       Q2.16      from FP32, saturated
=======================  =========  ============================================

Capture memory access
---------------------

The unit uses the ``CLIENT_CORR`` port, which shares slot 3 with the other
background clients in round-robin order. It requests word ``a`` of REF and
then word ``a`` of the PLAY buffer, holding each request until its grant, and
registers the returned words straight into a buffer of two word pairs. A new
REF request is raised only while a buffer entry is free, so no returned word
can be lost. Every word is read exactly once. Samples leave the buffer one at
a time, and the pipeline behind it takes a sample only when one is ready, so
grant jitter only adds bubbles.

Node sums
---------

The sums live in two one-port RAMs of 32 words of 174 bits, one for the even
and one for the odd nodes. The two nodes of a sample are always one even and
one odd node, so every sample does one read-modify-write in each RAM. A
sample is taken only on every second clock, on a fixed phase, so each RAM
reads on one phase and writes on the other and its single port never has two
accesses in one clock. The peak rate is one sample every two clocks.

The read of a node happens three clocks before the write of its new sum.
A sample that follows the previous one by two clocks therefore reads a node
before the previous sum is written back. The adder takes the last sum from
its own register instead of the RAM word whenever the node matches the last
node written in that RAM. Both RAMs are cleared in 32 clocks at the start of
every job, while the first words are fetched.

From the input register to the RAM write, the sample pipeline has 16 stages.
Each stage holds at most one 18 x 16 multiply, one add of up to 35 bits, the
45-bit weighted-term subtraction, or the 58-bit accumulate with its forwarding
multiplexer. The weight multiply ``f * t`` is split into a 9 x 18 and a
9 x 17 bit product whose sum needs a 28-bit add.

Node solver
~~~~~~~~~~~

The nodes are solved one at a time from node 63 down to node 0, so the
nearest filled node above each node is known when the LUT is written in
increasing order. A filled node takes 53 clocks in a fit, of which 43 are the
division, and 58 clocks in tracking. The two dividers run in parallel, one per
component. An empty node takes 5 clocks and no division.

Schedule
--------

The clock counts below were measured from ``i_start`` to ``o_done`` in the
unit test with N = 8,192. The background slot was taken by other clients 45 %
of the time in the fit and 80 % in tracking, at most twice in a row. The sums
need 2 clocks per sample and more when the two grants of a word take longer
than 16 clocks.

=================================  ==========  ==========
Phase                              Fit         Track
=================================  ==========  ==========
sums                               17,140      20,666
node solver                        3,171       3,355
LUT write and slope table          2,125       66
total                              22,436      24,087
=================================  ==========  ==========

With every grant at the 11-clock limit a word pair takes 24 clocks, so the
sums of 8,192 samples end within 24,700 clocks and a job within 30,600
clocks.

The 64 LUT entries leave on ``o_lut_wr`` at one entry per clock in node order,
with branch 0 and the bank given at start. The stream has no backpressure, so
the sequencer must have claimed the shadow bank and checked ``shadow_open``
before the start.

Control
-------

``i_start`` is taken only while ``o_busy`` is low, and the mode, chain,
buffer, N, banks, threshold and mu are latched on that clock. A job ends with
one of ``o_done`` or ``o_fail``. ``o_err`` holds the code of the last failure,
and ``o_sat_count`` holds the count of the last job until the next start.

``i_abort`` ends a job without done or fail. A capture memory request that is
waiting for its grant is still held until granted, as the memory protocol
requires, and its data is dropped. ``o_busy`` falls once the request, the
sample pipeline and the dividers are empty, within 60 clocks (45 were
measured for an abort during a division). The live LUT read request is
withdrawn at once. No slope is written once the abort is taken. An abort
after the first slope write of the job leaves the shadow bank without a
valid table, and the live bank's table is never touched.

=====================  ===========================================
Code                   Condition
=====================  ===========================================
``ERR_PIVOT``          no node reaches the fill limit
``ERR_NO_ALIGNMENT``   tracking from a live bank without a slope table
=====================  ===========================================

Ports
-----

Parameter ``CHAINS`` is the number of chains (2 in the Small-cell build).

=====================  ===  ====================  ==================================================
Port                   Dir  Type                  Description
=====================  ===  ====================  ==================================================
i_clk                  in   logic                 clock
i_rst_n                in   logic                 synchronous reset, active low
i_start                in   logic                 start a job, one clock, ignored while busy
i_abort                in   logic                 end the job without done or fail
i_mode                 in   solve_mode_e          ``SOLVE_IDENTIFY`` fit, ``SOLVE_TRACK`` tracking
i_chain                in   [CHAIN_W-1:0]         chain, selects the slope table
i_play_buffer          in   cap_mem_e             PLAY0 or PLAY1, u* or the tracking pass output
i_log2_n               in   [3:0]                 log2 N, 10 to 13
i_bank                 in   logic                 shadow bank, copied into ``o_lut_wr.bank``
i_live_bank            in   logic                 live bank read in tracking
i_amp_threshold        in   mag_t                 tracking amplitude threshold
i_mu                   in   fp32_t                tracking step mu
o_busy                 out  logic                 job in progress
o_done                 out  logic                 job finished after the last LUT and slope write
o_fail                 out  logic                 job failed, one clock
o_err                  out  err_e                 code of the last failure
o_sat_count            out  [15:0]                saturated nodes of the last job
o_cap_req              out  cap_req_t             capture memory, ``CLIENT_CORR``
i_cap_rsp              in   cap_rsp_t             capture memory, ``CLIENT_CORR``
o_lut_rd_req           out  logic                 live LUT read, held until granted
o_lut_rd_bank          out  logic                 bank read
o_lut_rd_node          out  [NODE_W-1:0]          node read
i_lut_rd_gnt           in   logic                 read taken
i_lut_rd_data          in   lut_entry_t           entry, the clock after the grant
o_lut_wr               out  lut_write_t           shadow LUT write stream, branch 0
i_slope_valid          in   CHAINS x 2            complete slope table per chain and bank
o_slope_en             out  logic                 slope table access
o_slope_we             out  logic                 slope table write
o_slope_chain          out  [CHAIN_W-1:0]         chain of the job
o_slope_bank           out  logic                 shadow bank, or the live bank for a tracking read
o_slope_node           out  [NODE_W-1:0]          node
o_slope_wdata          out  [BIN_SLOPE_W-1:0]     segment, slope or copied slope
o_slope_complete       out  logic                 the shadow bank's table is complete, one clock
i_slope_rdata          in   [BIN_SLOPE_W-1:0]     slope, the clock after the read
=====================  ===  ====================  ==================================================

The actuator LUT read port answers on the clock after ``i_lut_rd_en``, so a
grant can be given as the read enable of the chain's actuator whenever the
register block does not read it in the same clock.

Verification
------------

``make test-bin_fit_unit`` runs the unit with ``ozk_bin_slope`` beside it
against a behavioral capture memory
that grants slot 3 at random, with up to two competing grants in a row, and
returns noise outside ``rvalid``. The LUT read port is granted at random
half of the time. The slope tables see no APB write and a bank status of
zero, so their APB load rules are left to the top-level tests. Expected values come from the reference model
(``ozk_model.bin_fit``), an integer model of the sums, the node solver, the
fill, the slope table and the tracking update, through
``dv/tb/bin_fit/bin_fit_cases.py``. The fit stimulus has no samples between
the magnitudes of nodes 38 and 44, so nodes 39 to 43 are filled from their
neighbours with a tie at node 41, and the two lowest fitted nodes saturate.
The tracking run uses an amplitude threshold of 0.1 of full scale and a mu of
0.75, and two of its live nodes sit near full scale so that their update
saturates. The stimulus script also checks that the fitted nodes lie within
0.01 of the gain used to make the stimulus (4.7e-3 at worst), that every
tracking step between nodes 10 and 59 lies within 5 % of ``mu * r * P``
computed in floating point from the fitted set (3.4 % at worst), and that the
slope at node 60 is below half the slope at node 10.

=======================================  =============================================
Check                                    Result
=======================================  =============================================
fit, N = 8,192, 64 nodes                 64 exact, 59 filled, 2 saturated
slope table of the fitted bank           64 exact
tracking, N = 8,192                      64 exact, 58 nodes changed, 2 saturated
slope table copied by tracking           64 exact, both banks valid
tracking on a chain without slope table  ``ERR_NO_ALIGNMENT``, no write
fit on zero REF                          ``ERR_PIVOT``, no write
abort in the sums and in a division      no done, fail or write, idle within 45 clocks
abort in the LUT write                   no write after idle, slope table of the bank
                                         invalid
abort in the slope division              no done, fail or write, slope table invalid,
                                         idle within 60 clocks
reset in a fit, start on the next clock  64 exact
capture memory words                     each read exactly once, grant wait at most 11
=======================================  =============================================
