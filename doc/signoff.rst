Sign-off
========

The design is checked by the eight make targets below. Five of them run in
CI on every change: ``lint``, ``test``, ``elab``, ``mutants`` and
``mutants-eqy``. CI also runs ``coverage`` and ``formal``, which the
verification document describes. The targets ``synth`` and ``pnr`` run the
OpenROAD flow, and ``netlist-lut_gen`` simulates a netlist that the flow
wrote. These three are started by hand.

.. list-table::
   :header-rows: 1

   * - Target
     - Tools
     - Fails on
     - In CI
   * - ``make lint``
     - Verilator ``--lint-only -Wall``, slang ``-Wextra -Werror``
     - any warning or error in either shipped build
     - yes
   * - ``make test``
     - Verilator testbenches, Python reference model
     - any test that fails and is not a listed known failure
     - yes
   * - ``make elab``
     - Yosys with ``read_slang``
     - a latch, combinational loop, initial value, undriven or multiply
       driven net
     - yes
   * - ``make mutants``
     - ``scripts/mutants.py``
     - a surviving mutant without a waiver or a passing proof of
       equivalence, or a mutant that cannot be judged
     - yes
   * - ``make mutants-eqy``
     - ``scripts/mutants.py``, eqy with SymbiYosys
     - a proved mutant that eqy does not prove equivalent, or a control
       fault that eqy does not reject
     - yes
   * - ``make synth``
     - OpenROAD flow scripts, ASAP7
     - a missing report section, negative setup slack at the slow corner,
       or negative hold slack at the fast corner in a design with unit models
     - no
   * - ``make pnr``
     - OpenROAD flow scripts, ASAP7
     - a missing report or section, negative setup or hold slack at either
       corner, an unrouted net or a router DRC violation
     - no
   * - ``make netlist-lut_gen``
     - Icarus Verilog 13, ASAP7 cell models
     - a control output unknown in reset, a LUT entry that differs from the
       NumPy model, or a missing netlist
     - no

Both shipped builds are checked by ``lint`` and ``elab``. Each build has its
top module ``ozk_dpd_<build>`` and its file list ``rtl/ozk_dpd_<build>.f``, so a
source file joins the checks when it is added to a file list. A missing file
list fails the target. Logs are written to ``build/infra/``.

Lint
----

Verilator reads ``rtl/lint.vlt`` ahead of the file list. The file waives
``UNUSEDPARAM`` in the two packages. Every other waiver is a ``lint_off`` and
``lint_on`` pragma pair in the RTL around the signals or instance it waives
(39 ``UNUSEDSIGNAL``, 2 ``PINCONNECTEMPTY``). Each waiver has its reason in a
comment beside it, and ``make lint`` gives none on the command line. slang has no
waiver file in this flow, so a slang warning must be fixed in the source.

.. list-table:: Waivers
   :header-rows: 1
   :widths: 18 37 45

   * - Rule
     - Scope
     - Reason
   * - ``UNUSEDPARAM``
     - ``rtl/ozk_pkg.sv``, in ``rtl/lint.vlt``
     - The package holds the constants of both builds, the register map and the
       testbench, so each build leaves some of them unused.
   * - ``UNUSEDPARAM``
     - ``rtl/ozk_fp_pkg.sv``, in ``rtl/lint.vlt``
     - The package gives the latency of every FP unit, and the Small-cell build
       has no solver or correlator to use the multiply-accumulate ones.
   * - ``UNUSEDSIGNAL``
     - ``mu_saturated`` in ``ozk_bin_fit``
     - A saturated mu is used at its clamped value.
   * - ``UNUSEDSIGNAL``
     - ``invert_remainder`` and ``invert_by_zero`` in ``ozk_bin_fit``
     - The segment is never below 2048, so no zero divisor reaches the divider.
   * - ``UNUSEDSIGNAL``
     - function ``rounded_change`` in ``ozk_bin_node``
     - Step and mu keep the change within 2^14, so its upper bits repeat the
       sign.
   * - ``UNUSEDSIGNAL``
     - ``remainder`` and ``by_zero`` of ``g_divider`` in ``ozk_bin_node``
     - The divisor is never zero, because a filled node has at least
       ``FILL_MIN``.
   * - ``UNUSEDSIGNAL``
     - ``i_pprot`` in ``ozk_dpd``
     - APB protection is ignored.
   * - ``UNUSEDSIGNAL``
     - ``job_op_bank`` in ``ozk_dpd``
     - The LUT generator takes the shadow bank from the bank status instead.
   * - ``UNUSEDSIGNAL``
     - ``rep``, ``rep_index``, ``rep_first``, ``rep_last``, ``rep_decide``,
       ``cap_reason``, ``obs_bank`` and ``slot`` in ``ozk_dpd``
     - Observation status that nothing reads yet, and the slip hooks that the
       observation unit serves itself.
   * - ``UNUSEDSIGNAL``
     - ``step_used`` and ``halvings`` in ``ozk_dpd``
     - ILC steps and halvings are status that the registers do not map.
   * - ``UNUSEDSIGNAL``
     - ``unused_slope`` in ``ozk_dpd``, Macro build
     - The build has no slope tables, and the register block leaves the slope
       window unmapped.
   * - ``UNUSEDSIGNAL``
     - ``unused_fit`` in ``ozk_dpd``, Small-cell build
     - The bin fitter has no Gram step and no theta, and takes only mu of the
       solver settings and nothing of the coefficient map.
   * - ``UNUSEDSIGNAL``
     - ``i_frac`` in ``ozk_farrow``
     - The three lowest bits of the fraction are below the resolution of the
       taps.
   * - ``UNUSEDSIGNAL``
     - ``at_sum``, ``at_read``, ``at_acc`` and ``at_out`` in ``ozk_fp_cmac``
     - Each stage tap reads only the fields used at that stage.
   * - ``UNUSEDSIGNAL``
     - ``power_norm`` in ``ozk_ilc_clip``
     - The bin is the top 8 bits of the normalized power.
   * - ``UNUSEDSIGNAL``
     - ``scale_full`` in ``ozk_ilc_clip``
     - Only the scale bits of the shifted product are kept.
   * - ``UNUSEDSIGNAL``
     - ``scaled_i_r`` and ``scaled_q_r`` in ``ozk_ilc_clip``
     - The low 16 bits of the scaled magnitudes are truncated.
   * - ``UNUSEDSIGNAL``
     - ``power_norm`` in ``ozk_ilc_gain``
     - The mantissa keeps the top 16 bits of the normalized power.
   * - ``UNUSEDSIGNAL``
     - ``shifted_i`` and ``shifted_q`` in ``ozk_ilc_gain``
     - The shifted products keep their top bits only.
   * - ``UNUSEDSIGNAL``
     - ``i_cfg``, ``i_align``, ``i_auto_step``, ``i_auto_known``,
       ``i_auto_busy`` and ``i_cond`` in ``ozk_ilc_pass``
     - The sequencer uses the other configuration fields, and the first flag is
       implied by the index.
   * - ``PINCONNECTEMPTY``
     - ``u_ref_norm`` in ``ozk_ilc_pass``
     - The reference norm is reported only and never compared, so its zero, MSB
       and mantissa outputs are left open.
   * - ``PINCONNECTEMPTY``
     - ``u_divide`` in ``ozk_ilc_step``
     - A zero sum already gives an all-ones quotient, which saturates, so the
       divide-by-zero flag is left open, and the remainder is not used.
   * - ``UNUSEDSIGNAL``
     - ``i_index``, ``i_pair`` and ``i_rsp`` in ``ozk_ilc_writer``
     - The lane 0 index of a pair is even, and a write port returns no data.
   * - ``UNUSEDSIGNAL``
     - ``at_entry``, ``at_add``, ``before_add``, ``at_exit`` and ``at_write``
       in ``ozk_lut_gen``
     - Each stage tap reads only the fields used at that stage.
   * - ``UNUSEDSIGNAL``
     - ``square`` in ``ozk_norm_acc``
     - The two LSBs of every square are dropped, so that a term fits 32 bits.
   * - ``UNUSEDSIGNAL``
     - ``aligned`` in ``ozk_norm_acc``
     - Bits below the 24-bit mantissa are truncated.
   * - ``UNUSEDSIGNAL``
     - ``square_shifted`` and ``power_shifted`` in ``ozk_obs_gain_est``
     - Only the top bits of the normalized squares are kept.
   * - ``UNUSEDSIGNAL``
     - ``product_r`` and ``product_side_r`` in ``ozk_obs_gain_est``
     - The reciprocal LSB is dropped to keep a 16 x 16 product, and the low
       product bits lie below the FP32 fraction.
   * - ``UNUSEDSIGNAL``
     - ``rsqrt_ready`` and ``fixed_saturated`` in ``ozk_obs_gain_est``
     - Ready is checked only by an assertion, and saturation is redone per
       output.
   * - ``UNUSEDSIGNAL``
     - ``i_cond`` in ``ozk_obs_refine``
     - The refinement reads only the observation and REF of the stream.
   * - ``UNUSEDSIGNAL``
     - ``remainder`` and ``divide_busy`` in ``ozk_obs_refine``
     - The fit rounds down, so the remainder is not used, and the divider is
       started only from the fit state.
   * - ``UNUSEDSIGNAL``
     - ``remainder`` in ``ozk_obs_search``
     - The fraction is rounded down, so the remainder is not needed.
   * - ``UNUSEDSIGNAL``
     - ``i_align`` in ``ozk_observation``
     - The step of the alignment serves the ILC engine only.
   * - ``UNUSEDSIGNAL``
     - ``correction_full``, ``correction_r``, ``seed_dd_r`` and ``refined`` in
       ``ozk_recip``
     - The low bits of both products are dropped by design.
   * - ``UNUSEDSIGNAL``
     - ``i_bank_status`` in ``ozk_regs_chain``
     - The shadow window reaches this block through ``store_err``.
   * - ``UNUSEDSIGNAL``
     - ``status`` in ``ozk_seq``
     - The sequencer looks at a few fields of the bank status only.
   * - ``UNUSEDSIGNAL``
     - ``tap`` in ``ozk_seq``
     - The verified peak needs no slot strobe.
   * - ``UNUSEDSIGNAL``
     - ``cmp_greater`` in ``ozk_seq_decide``
     - Less or equal is all the decision needs.
   * - ``UNUSEDSIGNAL``
     - ``i_bank_status`` in ``ozk_seq_fit``
     - Only the live bank, shadow bank and shadow window are used.
   * - ``UNUSEDSIGNAL``
     - ``corr_pass_index`` in ``ozk_seq_fit``
     - The pass index is status only.
   * - ``UNUSEDSIGNAL``
     - ``gram_rd_valid``, ``gram_rd_data``, ``cond_estimate`` and
       ``theta_norm`` in ``ozk_seq_fit``
     - The Gram store read port and the solve figures are not mapped to
       registers.
   * - ``UNUSEDSIGNAL``
     - ``i_order`` in ``ozk_seq_steps``
     - The trial orders go to the trial leaf directly.
   * - ``UNUSEDSIGNAL``
     - ``status`` in ``ozk_seq_timer``
     - Only the live bank, the theta-valid flags and the shadow owner are used.

Elaboration
-----------

Yosys reads the whole build with ``read_slang`` and ``SYNTHESIS`` defined, so
the assertions are left out and RAMs above 4,096 bits map to the ASAP7
fakeram macros. The macros are read as black boxes from the platform Liberty
files under ``$FLOW_HOME/platforms/asap7/lib/NLDM``. After ``hierarchy`` and
``proc`` the following checks run:

- ``check -assert -nolatches -noinit`` fails on a combinational loop, a net with
  conflicting drivers, a used net without a driver, a latch cell or a wire
  with an initial value.
- ``select -assert-none`` on the latch cell types ``$dlatch``, ``$adlatch``,
  ``$dlatchsr`` and ``$sr``.
- An undriven check of its own. ``read_slang`` drives every bit that the RTL
  leaves undriven from a buffer of x, which ``check`` accepts as a driver.
  These buffers are given ``$anyseq`` drivers, ``opt_clean`` removes the ones
  whose nets are never read (function arguments and locals), and any
  ``$anyseq`` cell that is left fails the target. The log lists the affected
  nets.

The design is flattened by ``read_slang`` and not synthesized. With the
flip-flop LUT arrays the Macro build takes about 25 seconds, most of it in
``check`` and ``opt_clean``, and the Small-cell build about 3 seconds.

Mutants
-------

A mutant is a deliberate one-line fault in the RTL, applied to a copy of the
repository and never to the design itself. The 30 drawn rows are shared
across the units as follows, and three more rows (M34 to M36) carry the
faults of rows that left the table while their logic stayed in the design.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
   * - actuator
     - 6
   * - bank_mgr, regs, ilc, correlator, solver
     - 3 each
   * - observation (with the capture memory)
     - 4
   * - lut_gen, seq
     - 2 each
   * - bin_fit
     - 1

``dv/mutants/units.txt`` gives each unit its share, its RTL files and the
test targets run against its mutants. ``dv/mutants/mutants.tsv`` holds every
row with its old and new line, operator, class, test target, status and an
optional waiver. ``dv/mutants/joined.txt`` lists the units whose rows run in
CI. A unit joins when its own tests first pass.

Rows are drawn once for each unit:

.. code-block:: sh

   python3 scripts/mutants.py draw --unit bank_mgr --count 3

The candidate lines are the live RTL lines of the unit that are not blank,
comments, declarations, generate headers, reset conditions, assertions or
code under a ``SYNTHESIS`` conditional. Each candidate is classed as control
(conditions, comparisons, and assignments to states, valids, enables,
strobes, counters, pointers and similar) or datapath. Half of the rows of a
draw come from each class, and an odd row goes to the class the table holds
fewer of. ``shuf`` picks the lines and then one operator for each line, with
a random source derived from the unit name and its number of rows, so a draw
can be repeated. A later draw only adds rows, and a row is removed only when
it no longer builds or its line is gone.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Fault
   * - ``swap_eq``
     - ``==`` and ``!=`` exchanged
   * - ``swap_lt``
     - ``<`` and ``<=``, or ``>`` and ``>=``, exchanged
   * - ``swap_add``
     - binary ``+`` and ``-`` exchanged
   * - ``swap_and``
     - ``&`` and ``|``, or ``&&`` and ``||``, exchanged
   * - ``invert_cond``
     - the condition of an ``if`` inverted
   * - ``swap_mux``
     - the arms of a ``?:`` exchanged
   * - ``const_plus_one``
     - a constant replaced by the constant plus one
   * - ``drop_term``
     - the right operand of a binary operator dropped
   * - ``stick_reset``
     - a register assignment replaced by the register's reset value
   * - ``drop_not``
     - a ``!`` or ``~`` removed

``make mutants`` first runs each test target once without a mutant in a
copy of the repository. It must pass, and five times its run time (at least
120 seconds) becomes the time limit of its mutants. Each mutant is then
applied to a fresh copy and its test target is run there. The result is
written back to the status column.

Copies and their builds run in parallel, ``JOBS / 2`` at a time with two
compile jobs each. The unmutated runs start in the order of
``dv/mutants/units.txt``, which lists the units with the longest builds
first, and the mutants of a target start as soon as its unmutated run has
passed. When ccache is installed, every copy compiles through one cache
(``build/ccache``, or ``CCACHE_DIR`` if set). The unmutated run compiles
every object afresh with ``CCACHE_RECACHE``, so its time limit is that of a
full build, and it leaves its objects in the cache. A mutant then recompiles
only the compile units whose generated C++ its line changes, which is every
unit when the change reaches a model header. The runner prints the wall and
CPU seconds of every unmutated run and every row.

The register block's rows run ``test-top_regs_only``, the register test on
a harness that compiles no other test body (see Verification,
Top-level testbench). Its test body, field table, cycle limit and ``PASS``
line are those of ``test-top_regs``.

.. list-table:: Status
   :header-rows: 1

   * - Status
     - Meaning
     - Target result
   * - ``killed``
     - the test failed, including a testbench cycle watchdog
     - pass
   * - ``survived``
     - the test passed
     - fail, unless the row has a waiver
   * - ``no-build``
     - the mutated build does not compile
     - fail, the row must be replaced
   * - ``time-out``
     - the test ran past its time limit, or the ``timeout`` guard of its
       make target stopped the simulator (exit status 124)
     - fail
   * - ``gone``
     - the old line is no longer in the file
     - fail, the row must be replaced

A build error or a time-out never counts as a kill. A survivor gets a new
test or a proof of equivalence with eqy. At most two survivors may carry a
waiver instead, and each waiver is its written reason. The runner ends with
a line that counts the rows of each status and splits the survivors into
those proved equivalent in the run, those waived and those unexplained. With
no unit joined, the target reports that and passes.

Three rows left the table when their lines changed. M22 left when the loop
gain estimate of ``ozk_obs_gain_est`` was rewritten, M23 when
``ozk_obs_slip`` dropped the two aliases of its leading-one registers, and
M15 when the apply condition of ``ozk_select_ctrl`` took the immediate arm of
an ABORT. M31, M32 and M33 were drawn in their places. Their jobs stayed in
the design, so their faults were put back on the lines that now do those
jobs, as extra rows.

.. list-table:: Rows put back
   :header-rows: 1

   * - Row
     - Fault of
     - Fault on the present line
     - Result
   * - M34
     - M23, which survived the observation tests when it was drawn
     - the left shift that normalizes the slip limit one place too far
       (``WIDE_W`` in place of ``WIDE_W - 1``)
     - killed
   * - M35
     - M15
     - the time-out term dropped from the apply condition, which now also
       holds the immediate apply
     - killed
   * - M36
     - M22
     - the valid pipeline of the gain estimate held at zero, now two stages
       long where it followed the CORDIC latency
     - killed

No other fault was redrawn or rewritten. M28 moved with its line from
``ozk_seq_trial.sv`` to ``ozk_seq_trial_ctrl.sv`` when the sequencer was
split, with the same fault. The actuator row drawn in place of M15 was first
numbered M32, the number that the observation row drawn at the same time
also took, and it was renumbered M33. Other rows only follow their lines to
new line numbers.

A survivor is proved equivalent by ``make mutants-eqy``. For each row with a
source list ``dv/mutants/eqy/<row>.files``, ``scripts/mutants.py prove``
reads the sources with ``read_slang`` twice, the second time with the
mutated line, and eqy partitions both designs at their matched names and
proves every partition with SymbiYosys (smtbmc with Bitwuzla, depth 2). An
optional ``<row>.eqy`` adds sections to the eqy configuration. The same
proof is then run on the control fault of ``<row>.control``, a fault in the
same file that changes the outputs, and eqy must report that fault as not
equivalent. The ``sat`` strategy of eqy is not used, because it reported the
control of M18 as equivalent. A proof that passes with its control writes a
record, keyed by a digest of every file it read, into the mutant build
folder. ``make mutants`` takes a recorded proof of the same sources and
otherwise runs the proof itself, without the control. A row whose waiver
begins with ``proved equivalent by eqy`` counts as explained only if its
proof passed in the run.

.. list-table:: Proofs (``make mutants-eqy``)
   :header-rows: 1

   * - Row
     - Control fault
     - Partitions
     - Result
   * - M05
     - the guard forced to one in the right-shift branch of stage 2
     - 19
     - proved, and the control not equivalent in 1 partition
       (``round_up``)
   * - M18
     - the fault of M20, the live bank register held at its reset value
     - 901
     - proved, and the control not equivalent in 4 partitions
       (``live_r``)

The proof of M05 leaves the stage 2 integer, guard and sticky registers of
``ozk_fp_to_fixed`` out of the matching, so that the partition of the
round-up term holds both copies of them and reaches back to the stage 1
registers. With only the guard left out, the same proof fails in that
partition, because it then cannot see that the integer LSB is zero in the
left-shift branch. The proof covers the default widths of the module, which
the LUT generator uses. M17 remains waived on its written argument (see the
known issues).

Synthesis and layout
--------------------

``make synth`` runs the stock flow on the design named by ``SYNTH_DESIGN``
(``actuator`` by default), using ``syn/<design>/config.mk`` and its
constraint file. The flow runs in ``$FLOW_WORK/<design>``, which defaults to
``/tmp/ozk_flow/<design>`` and must lie outside the repository. The variable
``OZK_ROOT`` is passed to the flow as the repository root, for use in
``config.mk``. The flow is stopped after Yosys, and the netlist is timed by
OpenSTA with ``syn/sta.tcl``, which writes ``1_Post_synthesis.rpt`` with the
sections of the stock post-synthesis report, the worst path from ``i_rst_n``
and the ``check_setup`` list. The stock report is not used, because it reads
the SDC that the flow writes back out, which loses the zero load of the reset
tree (see Unit timing), and because it cannot load a black box, which has no
LEF view. ``scripts/flow_report.py`` reads the cell count from
``synth_stat.txt`` and the worst setup slack and the worst reset path from
``1_Post_synthesis.rpt``. The critical path must be timed at the slow corner
(``WC``). The target fails if a report or section is missing or the slack is
negative.

After timing, ``syn/model.tcl`` writes two timing models of the design,
``$FLOW_WORK/models/<design>_WC.lib`` for the slow corner and
``<design>_BC.lib`` for the fast corner. Each is a Liberty cell named after
the top module. A parent design reads the slow model for setup and the fast
model for hold. A design with a path from an input to an output gets its
models extracted by OpenSTA (``write_timing_model``). That command runs one
search per input bit, which takes hours on the large units, so a design whose
ports all start or end at registers is modelled from the slack of each port
bit instead. Each input, the reset included, then carries a setup and a hold
arc to ``i_clk``, and each output a clock-to-output arc, which is the latest output in the slow
model and the earliest in the fast one. The port slacks that OpenSTA gives are
the worst over both corners, so the hold arcs of both models come from the
smaller hold slack. Both models carry the same arcs, because OpenSTA drops an
arc of the second corner that is missing from the first. The arcs leave out
the port delays of the constraint, so a parent design charges its own. For
the reset this includes the tree allowance, which the parent charges once at
its own reset port. The arcs of a port-slack model are scalars, so they do not grow with the input
slew or the output load that the parent applies. On the LUT generator the
two kinds of model agree within 16 ps for setup, because the port-slack model
takes the larger of the rise and fall values, and within 4 ps for
clock-to-output at the smallest load. ``scripts/flow_report.py`` writes a
summary next to the models with the cell, flip-flop and RAM macro counts.

A design whose ``config.mk`` sets ``MODEL_UNITS`` reads the models of those
designs for its black boxes and adds their counts to its own, and ``make
synth`` refuses to start while one of the models is missing. For such a design
``syn/sta.tcl`` adds the worst hold slack at the fast corner and its path to
the report, and the worst paths into and out of each unit. The target then also fails on negative hold
slack at ``BC``, which covers every path across a unit boundary. ``make
synth-model`` copies the present constraint into the flow folder of a design
that is already synthesized in ``$FLOW_WORK``, then times and models it
again, for example once the models it reads exist.

Setting ``SYNTH_MEMORY_GB`` caps the address space of every flow process with
``prlimit``, so that an allocation past the cap ends the run. The cap
protects other builds only when it is below the memory that is free.

``make pnr`` runs the flow to the end for the same design (see Layout). Both
targets start from a clean flow folder.

Actuator
--------

One ``ozk_actuator`` with 12 branches, synthesized by ``make synth``
(``SYNTH_DESIGN=actuator``) on the RTL of commit be8c081, has 892,819
cells, 66,562 of them flip-flops, and 105,723 um^2 of cell area. Its worst
setup slack at the slow corner is +1,628.9 ps, on the path from the
``i_peak_limit`` port into the ``LIM^2`` multiply of the limiter. No
register-to-register path is slower. The reset paths are timed, and the
worst of them has +2,084.3 ps, to an output register of the peak limiter.
The worst hold slack at the fast corner is +36.7 ps.

.. list-table:: Cells by submodule (``make synth``)
   :header-rows: 1

   * - Submodule
     - Instances
     - Cells
     - Flip-flops
     - Area (um^2)
   * - ``ozk_lut_branch``
     - 12
     - 828,114
     - 61,680
     - 97,495
   * - ``ozk_peak_limiter``
     - 1
     - 32,365
     - 1,023
     - 3,745
   * - ``ozk_cordic_mag``
     - 2
     - 18,956
     - 564
     - 2,075
   * - ``ozk_adder_tree``
     - 4
     - 8,484
     - 1,608
     - 1,489
   * - ``ozk_actuator`` (input stage, pipelines, scaling, read port)
     - 1
     - 2,334
     - 921
     - 472
   * - ``ozk_tap_line``
     - 1
     - 1,723
     - 720
     - 355
   * - ``ozk_select_ctrl``
     - 1
     - 654
     - 45
     - 81

The branches are split further on the netlist that ``make synth`` writes
(``1_2_yosys.v``). Every register of a branch belongs to one part, and each
gate is counted with the first part, in the order of the table, whose
register inputs it reaches without passing another register. The gates that
reach only the ``o_rd_data`` port form the APB read multiplexer. This count
is done by a netlist trace outside the make targets.

.. list-table:: Cells of the 12 branches by part
   :header-rows: 1

   * - Part
     - Cells
     - Flip-flops
   * - LUT storage (both banks and their write enables)
     - 165,780
     - 49,152
   * - pair read multiplexers (stage 11)
     - 164,009
     - 1,536
   * - tap select (stage 10)
     - 25,231
     - 1,248
   * - interpolation multipliers and node step (stages 12 and 13)
     - 55,603
     - 2,784
   * - complex multipliers and complex sum (stages 14 and 15)
     - 327,911
     - 4,656
   * - ``x`` delay registers (stages 11 to 13)
     - 2,304
     - 2,304
   * - APB read multiplexer
     - 87,276
     - 0

The stage delays below come from OpenSTA run by hand on the same netlist
with the flow's constraint and the slow-corner (SS) libraries, without wire
parasitics. Each figure is the latest data arrival at the named registers,
clock to output included, against a 3,255 ps period. Stage 10 starts at the
``i_branch_cfg`` port and includes its 651 ps input delay.

.. list-table:: Worst arrival per stage
   :header-rows: 1

   * - Stage
     - Registers
     - Arrival (ps)
   * - 3 to 8, CORDIC rotations
     - ``stage_r``
     - 1,027.9
   * - 9, gain multiply
     - ``o_mag``
     - 998.6
   * - 10, tap select
     - ``address_r``
     - 1,516.6
   * - 11, LUT read
     - ``node_a_r``
     - 727.3
   * - 12, node step
     - ``step_i_r``
     - 637.1
   * - 13, interpolation
     - ``gain_r``
     - 960.7
   * - 14, complex products
     - ``ii_r``
     - 1,005.8
   * - 15, complex sum
     - ``o_product_i``
     - 738.1
   * - 16, tree 1
     - ``level2_r``
     - 296.2
   * - 17, tree 2
     - ``level4_r``
     - 290.6
   * - 18, tree 3
     - ``low_r``
     - 401.2
   * - 19, tree 4
     - ``o_sum``
     - 371.4
   * - 23, table
     - ``rsq3_r``
     - 781.8
   * - 24, scale
     - ``scale4_r``
     - 1,139.3
   * - 25, scaled sample
     - ``z5_r``
     - 1,101.1

The interpolation with one multiply per component lowered the actuator from
972,538 to 910,851 cells in ``make synth``. The carry-save adder trees
(23,504 to 8,484 cells), the 21-bit CORDIC without its unreachable clamp
(21,656 to 18,956) and the bypass copy taken from the tap line history
(2,731 to 2,334 cells and 448 fewer flip-flops in ``ozk_actuator``) brought
it to the figures above. Each of these was checked bit-exact by the actuator
tests before synthesis.

Unit timing
-----------

Every unit is synthesized and timed on its own by ``make synth
SYNTH_DESIGN=<unit>``. ``make synth-units`` runs the units of
``SYNTH_UNITS`` one after another and prints one result line for each. All
units share ``syn/common.mk`` and ``syn/constraint.sdc``. A unit's own
``syn/<unit>/config.mk`` gives only its top module, its sources, its top-level
parameters and the fakeram macros it uses, and then includes the shared file.
The shared file sets the ASAP7 platform, the slang frontend, the slow corner
(``WC``) for synthesis with both corners for timing, and the Liberty and LEF
files of the listed macros.

The constraint is a 3,255 ps clock on ``i_clk`` (307.2 MHz). Every other port
has a maximum input or output delay of 651 ps (20% of the period) and a
minimum of 50 ps. The constraint has no false path or multicycle path.

The reset ``i_rst_n`` is a synchronous input of every flip-flop that has one,
it is merged with other logic in places, and it gates ``o_dac_valid``,
``o_dac_pair``, ``o_pready`` and ``o_pslverr`` without a register, so its
paths are timed like those of any other input. Before placement one buffer or
inverter of the netlist can drive every reset pin of a unit, and the slew that
OpenSTA extrapolates for it from the Liberty tables says nothing about the
placed design (9.3 ns for one ``INVx1`` with 2,000 loads). ``make synth``
therefore sets ``OZK_RESET_IDEAL`` for OpenSTA, and the constraint file then
treats the reset tree as ideal:

- Every net that ``i_rst_n`` reaches through buffers and inverters only is
  given zero load (``set_load -subtract_pin_load 0``), so its driver switches
  as if unloaded. The port net keeps its pin load, and the port drives it with
  zero slew like any other input.
- The maximum input delay of ``i_rst_n`` is 951 ps, 300 ps above the other
  inputs, for the buffer tree that placement builds. Six levels of ``BUFx4f``
  at a fanout of 8, enough for 262,144 pins, take 236 ps at the slow corner
  without wire.

The gates in which the reset meets other logic, and the paths from the reset
to the outputs it gates, are timed as they are. OpenSTA 3.1.0 accepts
``set_ideal_network``, ``set_ideal_net`` and ``set_ideal_transition`` but
leaves the slews unchanged, so the constraint does not use them. ``make pnr``
does not set ``OZK_RESET_IDEAL`` and times the reset through the tree that the
flow has built. A target refuses to start when less memory is available than
``SYNTH_MIN_FREE_GB`` (8 GB by default).

The following units deviate from the shared settings.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Setting and reason
   * - ``actuator``
     - Hierarchical synthesis with area mapping, because a flat netlist of
       twelve branches does not map in reasonable time.
   * - ``ilc``
     - ``SYNTH_MEMORY_MAX_BITS`` is 4,352, because Yosys collects the 256 x 17
       square-root seed table as a ROM before mapping it to gates.
   * - ``corr_lane``
     - One lane of the correlator tile with an 18-bit ``B`` operand
       (``B_W = 18``), the wider of its two shapes.
   * - ``corr_tile_shell``
     - The correlator tile with its 64 lanes as black boxes, each timed by the
       model of ``corr_lane``. The wide lane stands for the narrow lanes as
       well, because slang gives the black box the port widths of the wide
       shape and extends the narrow operands to them.
   * - ``correlator``
     - The correlator with its tile as a black box, timed by the model of
       ``corr_tile_shell``.
   * - ``corr_tile``
     - Hierarchical synthesis of the whole tile, with each lane mapped as its
       own module.

The figures below are post-synthesis at the slow corner, before placement,
with ideal clocks and without wire parasitics, and include the port delays. Each was
measured with ``make synth SYNTH_DESIGN=<unit>``, and the two rows that read models were
timed again with ``make synth-model`` once the models existed. The column "RTL timed"
gives the commit for the rows measured with the reset timed, and for the other rows
says whether a row was measured on the RTL as it stands now or before the latest
changes to its unit. The rows marked "excluded" in the last column were measured while
the constraint declared a false path from ``i_rst_n``, so they exclude the reset
paths. The ``corr_tile`` run on the present RTL was stopped after 52 minutes, when it had
mapped 8 of its 64 lanes on the loaded machine, so its row is from before the latest
changes.

.. list-table::
   :header-rows: 1
   :widths: 14 15 10 11 30 10 10

   * - ``SYNTH_DESIGN``
     - Top
     - Cells
     - Worst setup slack
     - Worst path
     - RTL timed
     - Reset paths
   * - ``observation``
     - ``ozk_observation``
     - 750,532
     - +1,069.6 ps
     - the reject count of ``u_capture`` to ``o_cap_reason`` through a compare
     - 4d2de4c
     - timed
   * - ``obs_slip``
     - ``ozk_obs_slip``
     - 107,100
     - +1,524.8 ps
     - ``right_r`` to ``product_r``, a 16 x 16 product of the correlation
     - 142e517
     - timed
   * - ``capture_mem``
     - ``ozk_capture_mem``
     - 37,409
     - +1,621.1 ps
     - ``i_req`` to ``o_rsp``, without a register
     - 4063f4d
     - timed
   * - ``ilc``
     - ``ozk_ilc``
     - 145,432
     - +1,462.5 ps
     - ``sel_error_r`` of the pass to ``linear_i_r``, the linear product of
       law lane 0
     - f105f9c
     - timed
   * - ``corr_lane``
     - ``ozk_corr_lane``
     - 9,585
     - +1,254.1 ps
     - ``i_b_q`` to the product register ``iq_r``
     - 4063f4d
     - timed
   * - ``corr_tile``
     - ``ozk_corr_tile``
     - 626,680
     - +1,668.7 ps
     - the operand bus ``col_bus_q_r`` to the product register ``iq_r`` of a
       lane
     - before the latest changes
     - excluded
   * - ``corr_tile_shell``
     - ``ozk_corr_tile``
     - 633,901 with 64 lane models (20,525 without)
     - +1,776.7 ps
     - the operand bus ``col_bus_q_r`` to ``i_b_q`` of a wide lane model
     - be8c081
     - timed
   * - ``correlator``
     - ``ozk_correlator``
     - 1,036,159 with the tile model (402,259 without)
     - +1,504.0 ps
     - ``power_s3_r`` to ``power_s4_r`` in the basis generator
     - be8c081
     - timed
   * - ``solver``
     - ``ozk_solver``
     - 61,424
     - +1,659.4 ps
     - ``u_rsqrt.op_r`` to ``u_rsqrt.u_mul.s1_low`` in the reciprocal square root
     - b61aa18
     - timed
   * - ``lut_gen``
     - ``ozk_lut_gen``
     - 26,523
     - +1,889.8 ps
     - within the FP32 multiplier ``u_mul_im``
     - 4063f4d
     - timed
   * - ``bank_mgr``
     - ``ozk_bank_mgr``
     - 2,513
     - +1,573.4 ps
     - ``i_job_chain`` to ``o_arm``, without a register
     - 4063f4d
     - timed
   * - ``seq``
     - ``ozk_seq``
     - 34,809
     - +1,173.9 ps
     - ``i_bank_status`` to ``u_trial.floor_high_r``, through the select of the live bank's peak and a 16 x 16 product
     - b61aa18
     - timed
   * - ``regs``
     - ``ozk_regs``
     - 33,949
     - +877.1 ps
     - ``i_paddr`` to ``o_config_clear``, without a register
     - 859f56d
     - timed
   * - ``bin_fit``
     - ``ozk_bin_fit``
     - 77,376
     - +1,495.2 ps
     - ``stage_r[0]`` to ``stage_r[1]`` in the CORDIC of ``u_acc``
     - b61aa18
     - timed

Every unit timed here meets 307.2 MHz at the slow corner after synthesis
with its reset paths timed, apart from the ``corr_tile`` row. The smallest
margin is +877.1 ps, in the register block, on a path from an input port to
an output port. The worst reset paths have +1,527.1 ps (``regs``, to
``o_pslverr``, which the reset gates), +2,031.9 ps (``observation``),
+2,163.1 ps (``obs_slip``), +2,059.1 ps (``seq``), +2,025.9 ps
(``bin_fit``), +2,064.4 ps (``bank_mgr``), +2,074.2 ps (``lut_gen``),
+2,114.4 ps (``ilc``), +2,216.8 ps (``capture_mem``), +1,993.4 ps
(``solver``), +2,261.9 ps (``corr_lane``), +2,252.8 ps (``corr_tile_shell``)
and +2,086.5 ps (``correlator``). The Small-cell units are listed under
Small-cell build. The paths marked as
without a register run from an input port to an output port through logic
only, so each is charged both port delays. The full build times them again
across the unit boundaries (see Full build). A check with ``check_setup`` in
OpenSTA found no unclocked or unconstrained endpoint in the units without a
black box, nor in ``corr_tile_shell`` and ``correlator`` with their models.

The ILC engine, the bin fitter, the solver, the capture memory, the
observation unit and its slip check are above 40,000 cells and were timed at full size, because
their synthesis finished in reasonable time. The correlator tile is timed at
full size in two parts, one lane alone (``corr_lane``) and the tile with the
lane model in each of its 64 lanes (``corr_tile_shell``), which take minutes.
Its cell count then counts every lane as a wide one. The correlator is timed
with the model of that tile in its black box, so the paths between the tile
and the correlator are timed as well. The ``corr_tile`` row maps the whole
tile in one run and takes about an hour on a quiet machine.

The actuator figures in the actuator chapter were measured with the
reset timed, on the RTL of commit be8c081.

Full build
----------

The Macro build (top ``ozk_dpd_macro`` with its shipped parameters of four
chains, 12 branches and a 14-bit ORx) is synthesized and timed
hierarchically by ``make synth-macro``. Each unit below the top level is
first synthesized alone by ``make synth`` as in the unit table, in the order
of ``MACRO_UNITS`` (``corr_lane``, ``corr_tile_shell``, ``correlator``,
``actuator``, ``observation``, ``ilc``, ``solver``, ``lut_gen``,
``bank_mgr``, ``seq``, ``regs``), and leaves its model. ``make synth
SYNTH_DESIGN=macro`` then maps the top level (``ozk_dpd_macro``, ``ozk_dpd``
and ``ozk_seq_fit``) with the nine units as black boxes and times it with
OpenSTA against their models. The four chains share one actuator netlist and
model. Every path that crosses a unit boundary is timed at the top level from
the unit model, and every path inside a unit is timed in that unit's own run.

A flat run does not fit on the machine. One Yosys run of the whole build,
with every module kept and mapped once, was tried first. ``read_slang`` gives
every instance its own module, so it held the four actuators separately, and
it was ended by the kernel (signal 9) when the machine ran out of memory,
after 25 minutes and 8.8 GB, before any cell was mapped. OpenSTA needed 2.0 GB
for the 626,680 cells of the tile netlist, so a flat timing of about 5.5
million cells would need about 17 GB by the same ratio.

The figures below come from the steps of ``make synth-macro`` run one at a
time, with the reset paths timed. The actuator and the correlator units were
synthesized on the RTL of commit be8c081, the observation unit on 4d2de4c,
and the other units and the top level on b61aa18. None of these units has
changed between its commit and b61aa18, so the figures hold for the RTL of
b61aa18. Since then only the ILC unit has changed (the automatic step takes
the init gain, f105f9c). It was synthesized again alone (unit table), and the
full build has not been run on it. The whole target has not been run as one
command.

.. list-table:: Cells of the full build (``make synth-macro``)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Flip-flops each
     - RAM macros each
   * - ``ozk_actuator``
     - 4
     - 892,819
     - 66,562
     - none
   * - ``ozk_correlator`` with its tile
     - 1
     - 1,036,159
     - 42,741
     - none
   * - ``ozk_observation``
     - 1
     - 750,532
     - 51,020
     - 20 ``fakeram7_256x256``, 24 ``fakeram7_256x32``
   * - ``ozk_ilc``
     - 1
     - 144,562
     - 13,722
     - none
   * - ``ozk_solver``
     - 1
     - 61,424
     - 8,858
     - 5 ``fakeram7_128x64``
   * - ``ozk_regs``
     - 1
     - 33,949
     - 4,267
     - none
   * - ``ozk_lut_gen``
     - 1
     - 26,523
     - 4,814
     - none
   * - ``ozk_seq``
     - 1
     - 34,809
     - 3,672
     - none
   * - ``ozk_bank_mgr``
     - 1
     - 2,513
     - 348
     - 2 ``fakeram7_256x32``
   * - top level (``ozk_dpd_macro``, ``ozk_dpd``, ``ozk_seq_fit``)
     - 1
     - 3,059
     - 51
     - none

The full build has 5,664,806 cells, 395,741 of them flip-flops, and 51 RAM
macros (20 ``fakeram7_256x256``, 26 ``fakeram7_256x32`` and 5
``fakeram7_128x64``). The correlator count takes every tile lane as a wide
one, so it is slightly high.

The worst setup slack of the full build at the slow corner is +818.8 ps. The
path runs from the ``i_paddr`` port (651 ps input delay) through the APB
decode of the register block (1,068.9 ps to ``o_apb_theta_req``) and the
theta grant of the bank manager (115.7 ps) to the ``i_theta_wr_gnt`` port of
the solver, whose model asks 564.8 ps for setup. The worst reset path has
+1,527.1 ps (to ``o_pslverr``), and the worst hold slack at the fast corner
is +32.7 ps (from the correlator into the solver).

.. list-table:: Worst setup path into and out of each unit (``make synth SYNTH_DESIGN=macro``)
   :header-rows: 1
   :widths: 16 32 10 32 10

   * - Unit
     - Worst path into the unit
     - Slack (ps)
     - Worst path out of the unit
     - Slack (ps)
   * - actuator, chain 0
     - ``i_paddr`` port through the register block to ``i_lut_rd_node``
     - +1,705.6
     - ``o_drain`` to ``i_theta_wr_gnt`` of the solver
     - +1,363.5
   * - actuator, chains 1 to 3
     - same path
     - +1,705.6
     - ``o_drain`` or ``o_live_sel`` to the same port
     - +1,357.6 to +1,438.2
   * - solver
     - ``i_paddr`` port to ``i_theta_wr_gnt``
     - +818.8
     - ``o_theta_rd_req`` to its own ``i_theta_wr_gnt``
     - +2,246.4
   * - lut_gen
     - ``i_paddr`` port to ``i_theta_rd_gnt``
     - +1,059.6
     - ``o_theta_rd_req`` to ``i_theta_wr_gnt`` of the solver
     - +2,290.6
   * - bank_mgr
     - ``i_paddr`` port through the register block to ``i_apb_theta_req``
     - +1,061.5
     - the worst path of the build
     - +818.8
   * - observation
     - ``o_cap_cfg`` of the sequencer to ``i_cap_cfg``
     - +1,417.7
     - ``o_cap_apb_rsp`` to ``i_cap_rsp`` of the register block
     - +1,907.7
   * - regs
     - the ``i_paddr`` port into the unit
     - +1,388.5
     - the worst path of the build
     - +818.8
   * - correlator
     - ``o_fit_start`` of the sequencer to ``i_rhs``
     - +1,579.8
     - ``o_busy`` to its own ``i_start``
     - +2,266.0
   * - ilc
     - ``o_job_busy`` of the sequencer to ``i_play_start``
     - +1,775.9
     - ``o_pass_busy`` to ``i_rhs`` of the correlator
     - +2,270.4
   * - seq
     - ``o_status`` of the bank manager to ``i_bank_status``
     - +1,717.4
     - ``o_job_busy`` to ``i_theta_wr_gnt`` of the solver
     - +978.3

Each row gives the start and end point of the path, and the report of
``make synth SYNTH_DESIGN=macro`` lists them in its ``unit boundaries``
section. Of the paths in the table that start at a register of a unit
rather than at a port, the worst is the last row, +978.3 ps.
``check_setup`` reports 674 endpoints that no path reaches: 643 request
inputs of the observation unit (321 each from the playback and the
correlator, one from the pass writes), 20 inputs of the register block, 6 of
the ILC engine, 4 of the sequencer and the top-level register
``play_index_r[0]``. The ones traced by hand in an earlier run of this
build are driven by output bits that the source unit ties to a constant,
which therefore carry no clock-to-output arc in its model. Among them are
the request bits from the ILC engine and from the correlator, the top bit of
the ILC error norm and bit 0 of the ILC play index. The endpoints of this
run were counted by port, not traced one by one.

Hold across a unit boundary is timed at the fast corner from the ``_BC``
models (see Synthesis and layout). The reset paths are timed with the ideal
reset tree and its allowance of Unit timing. Clocks are ideal.

The hold check of a design with unit models was run on the correlator tile
(``make synth SYNTH_DESIGN=corr_tile_shell``, after ``make synth
SYNTH_DESIGN=corr_lane``). Its worst hold slack at ``BC`` is +36.7 ps, from
``bus_last_r`` to ``last_pipe_r[0]`` inside the tile. The worst hold path
into a lane model is +51.5 ps (``bus_first_r`` to ``i_first``) and the worst
out of one is +49.8 ps (``o_accumulate`` of lane 0 to ``o_last_done``).

Full build as one command
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-macro`` has not been run as one command on the present RTL. It
synthesizes every unit before the top level and takes hours, with the
actuator alone over an hour, and it must not share the machine with a
layout. Its steps were run one at a time instead, on the commits given
above, and they give the figures of the full build.

Small-cell build
----------------

The Small-cell build (top ``ozk_dpd_small`` with two chains, one memoryless
branch, a 10-bit ORx and the bin fitter) is synthesized and timed by ``make
synth-small`` in the same way as the Macro build. Each unit is synthesized
alone with the Small-cell parameters in the order of ``SMALL_UNITS`` and
leaves its model, and ``make synth SYNTH_DESIGN=small`` then maps the top
level (``ozk_dpd_small`` and ``ozk_dpd`` with its Small-cell glue) with the
eight units as black boxes and times it against their models. Both chains
share one actuator netlist and model. The ILC engine has no parameters and
shares its configuration with the Macro build. The defaults of the bin fitter
and of the slope tables are the Small-cell ones. ``ozk_dpd`` widens the ORx
samples to the 14-bit format before the observation unit, so the 10-bit port
does not change that unit.

.. list-table:: Small-cell units (``make synth SYNTH_DESIGN=<unit>``)
   :header-rows: 1
   :widths: 16 16 22 10 10 26

   * - ``SYNTH_DESIGN``
     - Top
     - Parameters
     - Cells
     - Flip-flops
     - RAM macros
   * - ``observation_small``
     - ``ozk_observation``
     - ``CHAINS`` 2
     - 749,245
     - 51,019
     - 20 ``fakeram7_256x256``, 24 ``fakeram7_256x32``
   * - ``actuator_small``
     - ``ozk_actuator``
     - ``BRANCHES`` 1
     - 126,406
     - 9,282
     - none
   * - ``ilc``
     - ``ozk_ilc``
     - none
     - 144,562
     - 13,722
     - none
   * - ``bin_fit``
     - ``ozk_bin_fit``
     - defaults (``CHAINS`` 2)
     - 77,376
     - 9,162
     - 2 ``fakeram7_64x256``
   * - ``bin_slope``
     - ``ozk_bin_slope``
     - defaults (``CHAINS`` 2)
     - 22,203
     - 4,325
     - none
   * - ``bank_mgr_small``
     - ``ozk_bank_mgr``
     - ``CHAINS`` 2, ``BRANCHES`` 1
     - 36,681
     - 8,401
     - none
   * - ``seq_small``
     - ``ozk_seq``
     - ``CHAINS`` 2
     - 32,577
     - 3,481
     - none
   * - ``regs_small``
     - ``ozk_regs``
     - ``CHAINS`` 2, ``BRANCHES`` 1, ``ORX_WIDTH`` 10
     - 22,752
     - 2,663
     - none

Every figure of this section was measured with the reset timed as described
under Unit timing. The observation unit was synthesized on the RTL of commit
4d2de4c, and the other units and the top level on b61aa18. None of these
units has changed between its commit and b61aa18. The ILC unit has changed
since (f105f9c) and was timed again alone, and the Small-cell build has not
been run on it.

.. list-table:: Worst setup paths of the Small-cell units
   :header-rows: 1
   :widths: 16 12 40 12 20

   * - ``SYNTH_DESIGN``
     - Worst setup slack
     - Worst path
     - Worst reset path slack
     - Reset path end
   * - ``observation_small``
     - +889.9 ps
     - ``o_reject_count`` register of the capture controller to the
       ``o_cap_reason`` port
     - +2,049.3 ps
     - ``step_r`` of the gain estimate in the refinement
   * - ``actuator_small``
     - +1,622.4 ps
     - ``i_peak_limit`` to ``limit_sq1_r`` of the peak limiter
     - +2,085.2 ps
     - ``o_pair`` register of the peak limiter
   * - ``ilc``
     - +1,462.5 ps
     - ``sel_error_r`` of the pass to ``linear_i_r`` of law lane 0
     - +2,114.4 ps
     - ``u_pass.u_ref_norm.flush_r``
   * - ``bin_fit``
     - +1,495.2 ps
     - ``stage_r[0]`` to ``stage_r[1]`` in the CORDIC of ``u_acc``
     - +2,025.9 ps
     - ``slope_wr_value_r``
   * - ``bin_slope``
     - +2,024.1 ps
     - ``i_job_chain`` to the read register of the table of chain 0, bank 0
     - +2,192.8 ps
     - ``loading_r``
   * - ``bank_mgr_small``
     - +1,667.8 ps
     - ``i_job_bypass`` to ``o_arm``, without a register
     - +2,177.8 ps
     - ``o_arm_now`` register
   * - ``seq_small``
     - +1,166.8 ps
     - ``i_bank_status`` to ``u_trial.floor_high_r``
     - +2,048.5 ps
     - ``u_trial.u_ctrl.phase``
   * - ``regs_small``
     - +1,125.7 ps
     - ``i_paddr`` to ``o_apb_theta_req``, without a register
     - +1,503.1 ps
     - the ``o_pslverr`` port, which the reset gates

``make synth SYNTH_DESIGN=small`` timed the top level against the eight unit
models. With its units the build holds 1,338,639 cells, 111,368 flip-flops
and 46 RAM macros (20 ``fakeram7_256x256``, 24 ``fakeram7_256x32``, 2
``fakeram7_64x256``). The worst path of the top level is +1,207.9 ps
(``i_paddr[15]`` into the bank manager), its worst reset path +1,503.1 ps
(to ``o_pslverr``) and its worst hold slack at the fast corner +35.9 ps
(``play_index_r`` into the observation unit). The worst path of the whole
build is therefore the +889.9 ps of the observation unit, and every path
meets 307.2 MHz at the slow corner after synthesis with its reset paths
timed.

The bank manager of the Small-cell build keeps its two theta arrays (128 x
32 bits each) in 8,192 flip-flops, because at two chains they are not above
the 4,096-bit macro limit, so it is larger than the Macro one.

Layout
------

``make pnr SYNTH_DESIGN=<unit>`` runs the stock flow through placement,
clock tree, routing and the final report, with the same ``config.mk`` and
constraint as ``make synth``. The reset is timed, because it is buffered
after placement, and every data port and the reset carry both a minimum and
a maximum delay. The flow's final report step runs ``syn/finish.tcl``, which
writes ``6_corners.rpt`` with the worst setup and hold slack of each corner,
the worst path of each, and the number of signal nets that have no wire.
``scripts/flow_report.py --stage finish`` then reads these reports:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Report
     - Checked
   * - ``6_finish.rpt``
     - the worst setup slack over both corners and the hold violation count
   * - ``6_corners.rpt``
     - the worst setup and hold slack at ``WC`` and at ``BC``, each matched
       against the slack of its reported path, which must be timed at that
       corner, and the unrouted net count
   * - ``5_2_route.log``
     - the violation count of the last detailed routing iteration
   * - ``5_route_drc.rpt``
     - the violations listed, which must equal that count

A missing report, section or corner, or a line that does not parse, fails
the target, as do a negative slack, a hold violation, an unrouted net or a
router DRC violation. The detailed route step of the flow stops with an
error on an unrouted net but does not write a count, so ``syn/finish.tcl``
counts the signal nets with two or more pins and no wire. ``make
pnr-report`` writes the final report of a finished layout again and checks
it, without rerunning any earlier step.

Each layout runs in a fresh clone of the repository, with ``FLOW_WORK``
outside it, four threads (``JOBS=4``) and ``SYNTH_MEMORY_GB`` below the free
memory. A unit is laid out whole when its netlist has about 40,000 cells or
fewer. The detailed router of the ``lut_gen`` run peaked at 7.9 GB for
26,523 cells.
A larger unit is laid out only at a reduced size set by its own parameters
(fewer branches, lanes or search lanes), never with logic removed.

The table lists every unit with the layout it has had. Cells are counted
after synthesis (see Unit timing). A layout result gives the worst setup and
hold slack at the slow (``WC``) and fast (``BC``) corner after routing, the
number of unrouted nets and the number of router DRC violations.

.. list-table:: Layout runs (``make pnr SYNTH_DESIGN=<unit>``)
   :header-rows: 1
   :widths: 13 13 12 14 48

   * - Unit
     - Parameters
     - Cells
     - Left out
     - Result
   * - ``lut_gen``
     - shipped (``BRANCHES`` 12)
     - 26,523
     - nothing
     - stopped in detailed routing, so no result. After global routing the
       worst setup slack was +1,571.1 ps at ``WC`` and the worst hold slack
       +18.0 ps at ``BC``, with 3,211 hold buffers inserted, no global
       routing overflow and no antenna violation (see below).
   * - ``corr_lane``
     - ``B_W`` 18
     - 9,585
     - nothing
     - not run, because the ``lut_gen`` layout had not finished
   * - ``capture_mem``
     - shipped
     - 37,409
     - nothing
     - not run, as above
   * - ``bank_mgr``
     - shipped
     - 2,257
     - nothing
     - not run, waiting for its registered LUT write to reach the main branch
   * - ``regs``
     - shipped
     - 32,657
     - nothing
     - not run, as for ``corr_lane``
   * - ``seq``
     - shipped
     - 34,040 before the sequencer was split into smaller modules
     - nothing
     - not run, as for ``corr_lane``
   * - ``solver``
     - shipped
     - 61,445
     - nothing
     - not run. The solver has no parameter that shrinks it, and at 61,445
       cells it needs about 18 GB.
   * - ``actuator``
     - ``BRANCHES`` 1 would be the reduced size
     - about 130,000 at one branch, 892,630 at 12
     - 11 of 12 branches at the reduced size
     - not run. Even one branch is over three times the size that routes in
       an hour.
   * - ``ilc``, ``bin_fit``, ``observation``, ``correlator``
     - shipped
     - 144,562, 86,152, 734,019 and about 1,000,000
     - nothing
     - not run. The ILC engine and the correlator have no size parameter.
       The bin fitter and the observation unit have a ``CHAINS`` parameter,
       whose effect on their size was not measured.

The ``lut_gen`` run was started from a clone of the main branch at the
commit before the sequencer was split, and its flow folder holds the stock
reports only. A finished run gives its result line through ``make pnr-report
SYNTH_DESIGN=lut_gen`` with the same ``FLOW_WORK``, which writes
``6_corners.rpt``.
The machine was shared with several large Verilator builds, which left
between 0 and 6 GB of memory free and put part of the router in swap. Global
routing took 38 minutes, almost all of it in pin access. The first detailed
routing iteration took 57 minutes and left 6,818 violations for the
iterations that follow. The run was stopped by hand halfway through the
second iteration (5,018 violations left), after 3 hours in all, to free the
machine for the simulations of the same day, so no layout has finished. The figures after global routing come from the flow's own
``5_global_route.rpt`` with parasitics estimated from the global routes.

Netlist tests
-------------

``make netlist-lut_gen`` runs the unit testbench of the LUT generator
(``dv/tb/lut_gen/tb_lut_gen.sv``) in Icarus Verilog 13 on the final netlist
of its layout (``6_final.v`` under ``$FLOW_WORK/lut_gen``, or the file named
by ``NETLIST_LUT_GEN``), with the ASAP7 RVT cell models and ``empty.v`` from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. Specify blocks are left out,
so the run checks function and not timing. The netlist keeps no parameters,
so the target gives its module header back the ``BRANCHES`` parameter that
the testbench sets, and the testbench checks the number of entries written
against it. The test data come from the NumPy FP32 model
(``dv/tb/lut_gen/gen_lut_cases.py``) as in ``make test-lut_gen_unit``.

Every flip-flop of the netlist starts at x. The testbench holds the reset
for four clocks and then requires ``o_busy``, ``o_done``,
``o_theta_rd_req``, the valid of ``o_lut_wr`` and ``o_sat_count`` to be known.
It then runs three coefficient sets and a reset in mid-run, and every LUT
entry must match the model bit for bit. The reset check was seen to fail on
a copy of the testbench that never asserts the reset.

The target passed on the synthesized netlist of the ``lut_gen`` layout run
(``NETLIST_LUT_GEN`` set to its ``1_2_yosys.v``, 26,523 cells). It wrote all
768 entries of each of the four runs exactly, 86 of them saturated in the
second coefficient set, in about 10,500 clocks and 160 s of processor time.

The LUT generator was chosen because it is the largest unit laid out so far
with a data path that can be checked against the model. A netlist test of
the top level was not run. The smallest top level that keeps every unit
(``ozk_dpd`` with one chain and one branch) still holds the correlator tile
of 64 lanes, the observation unit and the ILC engine, well over a million
cells. It cannot be synthesized flat on this machine (see Full build), and
at the speed measured on the LUT generator, about 65 clocks per second of
processor time for 26,523 cells, Icarus would need roughly one second of
processor time per clock.

Continuous integration
----------------------

``.ci/run`` installs the Debian packages that the build uses (make, g++,
perl, coreutils, git, ccache) and the pinned Python packages scipy 1.16.3, py3gpp
0.6.0 and importlib-resources 7.1.0. It checks that Verilator,
verilator_coverage, slang, Verible, Yosys, SymbiYosys with its solvers and
the other tools are on the path. ``make lint``, ``make elab``, ``make
formal`` and ``make mutants-eqy`` (with two jobs) run in the background while
``make test`` runs, then ``make coverage`` reports the data of the test run
and ``make mutants`` runs last, taking the proofs that ``make mutants-eqy``
recorded.
The run time of each target is printed. The run ends with the test runner's
``N passed, N failed`` line and exits non-zero if any target failed.

Results
-------

The table gives one run of ``.ci/run`` in a fresh clone on 8 cores, with one
unit synthesis running beside it. ``make lint`` and ``make elab`` run in the
background during ``make test``, so their times overlap it.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Run time
   * - ``make lint``
     - both builds clean
     - 13 s
   * - ``make test``
     - 87 passed, 0 failed, with ``observation_budget`` reported as a listed
       known failure
     - 950 s
   * - ``make elab``
     - both builds clean
     - 37 s
   * - ``make mutants``
     - all 30 rows of the ten units: 26 killed, M05 and M17 waived as
       equivalent, M18 counted as proved equivalent by an earlier proof on
       the bank manager of that time, and M27
       survived, because the register test had lost its check of a
       ``DISCARD`` written without byte 0 when it was rewritten to read its
       table from the register description. The check was put back after
       this run (see below).
     - 1,230 s

The whole run took 36 minutes 26 seconds and failed on M27, over the
half-hour aim that applies once every unit runs at the top level. After it,
the ``DISCARD`` check was restored in ``test-top_regs``. That test passes on
the design, and with M27 applied to a copy of the repository it fails on the
check, so M27 is killed. The other mutant rows were not run again after
this change. The mutant step is the larger part, because every
row rebuilds and reruns its unit's tests, and the rows of the register block
rebuild the top-level harness. ``make synth`` was run by hand on every unit
and ``make synth-macro`` step by step (see Unit timing and Full build),
and ``make pnr`` has been started on the LUT generator only (see Layout).
The run above predates ``make coverage`` and ``make formal`` in CI, whose figures are in the
verification document.
