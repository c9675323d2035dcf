Actuator
========

Each chain has one ``ozk_actuator``. It is a fixed pipeline of
``ACT_LATENCY`` (28) register stages without backpressure. A pair enters every
clock, valid or not, and leaves 28 clocks later with the valid bit it entered
with. The arithmetic is the one given in the interface specification under
"Actuator arithmetic".

Clocks are counted from the clock in which a pair is presented at the input
(clock 0). Stage ``k`` is the register that holds the pair during clock
``k``, so the pair is on ``o_dac_pair`` during clock 28. The work listed for a
stage is the logic in front of its register, done in clock ``k - 1``. The same
numbering holds in bypass, in playback and across swaps.

Pipeline
--------

=====  ====================  =============================================================
Clock  Stage                 Work
=====  ====================  =============================================================
1      input                 source select, invalid pair zeroed, frame strobe, selection tag
2      magnitude 1           ``|I| << 3`` and ``|Q| << 3``, CORDIC iteration 0
3-8    magnitude 2-7         CORDIC iterations 1 to 12, two per clock
9      magnitude 8           gain multiply of ``X`` by 39797, shift by 19
10     tap select            ``x(n - m)`` and ``mag(n - m - g)`` per branch and lane, node index and fraction
11     LUT read              nodes ``idx`` and ``idx + 1`` from the even and odd arrays of the tagged bank
12     node step             ``b - a`` at 17 bits
13     interpolation         ``(512 a + (b - a) f) >> 9``
14     complex products      ``x_I L_I``, ``x_Q L_Q``, ``x_I L_Q``, ``x_Q L_I``
15     complex sum           ``P_I`` and ``P_Q``, 32-bit operands and 33-bit results
16     tree 1                two carry-save levels, 13 rows to 6
17     tree 2                two carry-save levels, 6 rows to 3
18     tree 3                last carry-save level, low 19 bits of the final add
19     tree 4                high 18 bits with the carry, exact 37-bit sum
20     output scaling        shift right by 13, ``sat16``, bypass chosen by the tag
21     limiter squares       ``y_I^2``, ``y_Q^2`` and ``LIM^2``, with ``LIM`` sampled
22     limiter power         ``P``, the test ``P > LIM^2`` and ``e``
23     table                 ``j`` and ``RSQ[j]``
24     scale                 ``LIM * R`` shifted to ``s``
25     scaled sample         ``z = trunc(y * s / 65536)``, or ``y`` if under the limit
26     guard squares         ``z_I^2``, ``z_Q^2``, ``LIMg^2`` and ``Q``, with ``LIMg`` sampled
27     guard compare         ``z_I^2 + z_Q^2 > LIMg^2`` per sample
28     output                clamp to ``[-Q, Q]``, zero when not valid, guard pulse
=====  ====================  =============================================================

A stage may hold one 16x16 multiply, two chained adds of up to 32 bits, or
one 32-bit add with a 2:1 mux. Stage 15 adds two 32-bit products, a 32-bit
add whose carry out is the 33rd bit. The adder tree keeps its rows in
carry-save form (3:2 compressors, which have no carry chain) and splits the
final 37-bit add into a 19-bit half in stage 18 and an 18-bit half in stage
19, so no add in the tree is wider than 19 bits. The sums wrap modulo 2^37,
which is exact because the branch sum always fits. The rounding constant 4096
enters the tree as a thirteenth row, so stage 20 only shifts, saturates and
selects.

Three stages go beyond the rule. Stage 10 chains the 5-bit tap index
arithmetic, its 32:1 multiplexers and the 7-bit node index check and 5-bit
increment. Stage 24 ends its 16x17 multiply in a right shift by 1 to 16
places, and stage 25 folds the truncation bias into its multiply and ends in
a 2:1 mux. All three are covered by the worst slack of the actuator given
under Timing.

Interpolation takes two multiplies per lane, one for I and one for Q. The
step ``b - a`` is formed at 17 bits in stage 12, because the difference of two
Q3.13 nodes can reach twice full scale. Stage 13 adds ``512 a`` into the
17x10 product as one more partial-product row, so the stage remains smaller
than a 16x16 multiply. The result after the shift by 9 equals
``a + (((b - a) f) >> 9)`` of the interface specification and always lies
between ``a`` and ``b``. For ``idx >= 63`` the node is 63 and ``f`` is forced
to zero.

The CORDIC works on 21-bit signed ``X`` and ``Y``. For any 16-bit sample both
stay below 2^20 in magnitude (610,499 is the largest value found near the
corners of the input range), and ``mag`` stays near the true magnitude, whose
largest value is 46,341. The clamp of ``mag`` to 65535 can therefore never act
and is not built, so stage 9 is a single constant multiply. Assertions check
that ``X`` never reaches its sign bit and that ``mag`` fits 16 bits.

The scale ``(LIM * R << e) >> 16`` is formed as ``(LIM * R) >> (16 - e)``,
which is the same integer because ``e`` is at most 15. The truncation toward
zero of ``y * s`` is done by adding 65535 to a negative product before the
arithmetic shift.

Tap line
~~~~~~~~

The tap line sits after stage 9, where ``x`` and ``mag`` of a pair first
exist together. It holds the current pair and 15 older samples of each, which
is enough for ``m + g <= 15`` in lane 0 (lane 1 of a pair is sample ``n`` and
lane 0 is ``n - 1``). A pair that is not valid enters the line as zeros, and
the line is cleared by reset. Pairs that were in the magnitude stages when
reset was asserted are marked not valid, so they also enter as zeros and the
first output pairs after reset are exact. A delay plus lag above 15 is held
at tap 15, but the register block must never program one.

The bypass path reads the same history. The deepest full pair of the window
is the pair of stage 16, and only stages 17 to 19 of the bypass copy have
registers of their own.

Selection
---------

The selection tag (``SEL_BYPASS``, ``SEL_BANK0``, ``SEL_BANK1``) is set for
each pair at the input stage and travels with it. The LUT read of stage 11 for
all branches and both lanes, and the bypass choice of stage 20, use that tag.
``o_live_sel`` shows the tag of the pair in the input stage.

An arm (``i_arm`` high for one clock, target ``i_arm_sel``) in clock ``a``
makes a change pending from clock ``a + 1``, shown on ``o_armed``. The change
is applied to the first pair presented after clock ``a`` that carries a frame
strobe. The frame strobe is ``i_tx_slot`` of a valid pair in traffic and
``i_play.first`` of a valid playback pair in playback. A strobe in clock ``a``
itself does not apply the change.

If ``i_strobe_timeout`` (``T``) is not zero and no strobe is presented in
clocks ``a + 1`` to ``a + T``, the change is applied to the pair presented in
clock ``a + T + 1``, valid or not, whether or not it carries a strobe, and
``o_timeout_hit`` pulses. An arm raised while a change is pending replaces the
pending target and restarts the timeout from its own clock.

An arm raised with ``i_arm_now`` high is applied to the pair presented in
clock ``a + 1``, with or without a strobe, and ``o_timeout_hit`` stays low.
The bank manager uses it only to end a trial when a job is aborted.

``i_withdraw`` in clock ``w`` drops a pending change that is not applied in
clock ``w``. The tag does not change, no ``o_ack`` follows and ``o_armed`` is
low from clock ``w + 1``. If the change is applied in clock ``w`` (a strobe,
the timeout or ``i_arm_now``), the withdraw has no effect and the change is
acknowledged as usual, so the caller must treat it as applied and arm the
flip back. An arm in clock ``w`` wins over the withdraw. A withdraw with no
change pending does nothing.

When a change is applied to the pair of clock ``f``, ``o_ack`` is high for
clock ``f + 1`` only, ``o_live_sel`` shows the new tag from clock ``f + 1``
and ``o_armed`` is low from clock ``f + 1`` unless the same clock armed a new
change. ``o_drain`` is high from clock ``f + 1`` to ``f + 32``
(``ACT_LATENCY + 4`` clocks). The last pair with the old tag leaves in clock
``f + 27``, so no pair of the old selection is in flight once ``o_drain``
falls. A change to the tag already in force is applied and acknowledged like
any other.

LUT storage
-----------

Every branch keeps two banks of 64 complex nodes (Q3.13) in flip-flops. Even
and odd nodes are held in separate arrays, so the two neighbours of either
lane come from different arrays in the same clock. The arrays are not reset.
Both banks are empty after reset, and the bank manager never selects a bank
that has not been written completely, so no pair reads an unwritten node.

A shadow write (``i_lut_wr``) stores one node per clock and lands at the end
of its clock. A pair presented in clock 0 reads its nodes in clock 10, so it
sees every write presented up to clock 9. Writes must go only to a bank that
neither the input stage nor any pair in flight uses. The bank manager enforces
this, and an assertion checks it.

The read port for the APB window returns the node named by
``i_lut_rd_bank``, ``i_lut_rd_branch`` and ``i_lut_rd_node`` one clock after
``i_lut_rd_en``, and holds it until the next read. A write in the same clock
as the read is not seen. A branch number of ``BRANCHES`` or above reads zero.

Peak limiter
------------

``LIM`` is the value on ``i_peak_limit`` in clock 20 of the pair, and
``LIMg`` the value in clock 25. With a register block that updates the limit
at the end of the APB access, a write therefore takes effect at the limiter
input and at the guard on the clock after the access, as the interface
specification requires. ``o_guard_hit`` is high in clock 28 of a valid pair
for which either sample was clamped. It is never raised for a pair that is
not valid, whose output is zero.

``RSQ`` is computed at elaboration by a constant function that finds the
largest ``r`` with ``r^2 (j + 1) <= 2^40``. It is split into a 64-entry and a
128-entry table on the top bit of ``j``.

The module ``ozk_peak_limiter`` is shared. It holds stages 21 to 28,
including the output register, and zeroes a pair that is not valid.

Ports
-----

``BRANCHES`` (default ``MACRO_BRANCHES``) sets the number of LUT branches,
from 1 to 12.

=====================  ===  ===========================  ==================================================
Port                   Dir  Type                         Description
=====================  ===  ===========================  ==================================================
i_clk                  in   logic                        clock
i_rst_n                in   logic                        synchronous reset, active low
i_tx_valid             in   logic                        traffic pair valid
i_tx_slot              in   logic                        slot strobe of the traffic pair
i_tx_pair              in   pair_t                       traffic pair
i_play                 in   play_stream_t                playback stream, shared by the chains
i_src_play             in   logic                        1 selects playback, 0 traffic
i_arm                  in   logic                        arm a change of selection, one clock
i_arm_sel              in   sel_e                        selection to arm
i_arm_now              in   logic                        the arm applies in the next clock without a strobe
i_withdraw             in   logic                        drop the pending change, one clock
i_strobe_timeout       in   logic [31:0]                 clocks without a strobe before a pending change applies, 0 = off
o_ack                  out  logic                        a change was applied, one clock
o_timeout_hit          out  logic                        the change was applied by the timeout, one clock
o_armed                out  logic                        a change is pending
o_drain                out  logic                        pairs of the previous selection may be in flight
o_live_sel             out  sel_e                        tag of the pair in the input stage
i_branch_cfg           in   branch_cfg_t [BRANCHES]      delay and lag per branch, static while in use
i_peak_limit           in   mag_t                        peak limit register
o_guard_hit            out  logic                        the guard clamped this output pair
i_lut_wr               in   lut_write_t                  shadow write, one node per clock
i_lut_rd_en            in   logic                        LUT read request
i_lut_rd_bank          in   logic                        bank to read
i_lut_rd_branch        in   logic [BRANCH_W-1:0]         branch to read
i_lut_rd_node          in   logic [NODE_W-1:0]           node to read
o_lut_rd_data          out  lut_entry_t                  node read, one clock after the request
o_tap                  out  tap_stream_t                 input stage pair after source select and zeroing, its valid and frame strobe
o_dac_valid            out  logic                        output pair valid
o_dac_pair             out  pair_t                       output pair, zero when not valid
=====================  ===  ===========================  ==================================================

Reset clears the selection to bypass, the pending change, the drain count,
the valid bits, the tap line and the output register. The reset is
synchronous, so ``o_dac_valid`` and ``o_tap.valid`` are low from the clock
after ``i_rst_n`` is first sampled low until the first pair presented after
reset reaches them. Inputs presented while ``i_rst_n`` is low are ignored.

Modules
-------

==================  ========  ====================================================
Module              Clocks    Contents
==================  ========  ====================================================
ozk_actuator        28        input stage, pipelines, output scaling, read port
ozk_select_ctrl     1         tag, arm, timeout, acknowledge and drain count
ozk_cordic_mag      8         one lane's magnitude (``CORDIC_LATENCY``)
ozk_tap_line        0         history of ``x`` and ``mag`` (window of ``TAP_SAMPLES``)
ozk_lut_branch      6         banks, tap select, read, interpolation, complex product
ozk_adder_tree      4         exact carry-save sum of 2 to 13 terms
ozk_peak_limiter    8         limiter, guard and output register (``LIMITER_LATENCY``)
==================  ========  ====================================================

Assertions
----------

The modules carry these concurrent assertions, compiled unless
``SYNTHESIS`` is defined:

* no shadow write targets a bank used by the input stage or by a pair in
  flight,
* ``o_dac_valid`` equals the input valid of 28 clocks before, and
  ``o_dac_pair`` and ``o_tap.pair`` are zero when not valid,
* the tag changes only with ``o_ack``, after a strobe, with
  ``o_timeout_hit`` or for an arm raised with ``i_arm_now``, and ``o_ack``
  follows a pending change, which it clears,
* a withdraw that meets no apply keeps the tag and raises no ``o_ack``, and
  nothing is pending after a withdraw,
* every output sample satisfies ``z_I^2 + z_Q^2 <= LIMg^2``,
* the scale ``s`` fits in 16 bits and the CORDIC ``X`` never reaches its
  sign bit,
* the tap line shifts by one pair a clock and is zero after reset,
* no write goes to the bank that a branch reads in the same clock.

Timing
------

Synthesis is run by ``make synth`` (``SYNTH_DESIGN`` defaults to
``actuator``), which runs the stock OpenROAD flow on ASAP7 with
``syn/actuator/config.mk`` and ``syn/constraint.sdc`` in a work folder
outside the repository and times the netlist at the slow corner (WC).
The constraint is a 3.255 ns clock with input and output delays of 20% of the
period (maximum) and 50 ps (minimum) on every port. Synthesis is hierarchical
and uses the flow's short mapping script, because a flat netlist of twelve
branches (about 600,000 generic gates before mapping) does not map in
reasonable time. A full-size run takes 30 to 50 minutes depending on the
load of the machine, of which Yosys takes about 16. The post-synthesis
timing takes most of the rest and peaks at about 5 GB of memory.

=========  ==============  ========  ================  ===========  ==============  ===============
Branches   Mapping         Cells     Area (um^2)       Worst slack  Minimum period  Worst path
=========  ==============  ========  ================  ===========  ==============  ===============
12         short (area)    892,819   105,723           +1,628.9 ps  1,626.1 ps      ``i_peak_limit``
1          short (area)    126,406   not measured      +1,622.4 ps  not measured    ``i_peak_limit``
=========  ==============  ========  ================  ===========  ==============  ===============

The figures are post-synthesis at the slow corner, before placement, and
include the input delay. The worst path starts at the limit port and ends
after the ``LIM^2`` multiply of stage 21, so every register-to-register stage
closes with more than 1.6 ns to spare and placement wiring is not expected to
break timing. The 12-branch row was measured on the RTL of commit be8c081
with the reset timed, and its worst reset path has +2,084.3 ps. The
one-branch row is the Small-cell actuator (``SYNTH_DESIGN=actuator_small``)
on the RTL of commit 4063f4d with the reset timed, and its worst reset path
has +2,085.2 ps. The cells
of each submodule are listed in the sign-off document under "Actuator". The
actuator has not been placed or routed.
