# Ozark-DPD

Ozark-DPD is a digital predistortion engine for 5G NR radio units. The Macro
build linearizes four transmit chains at 614.4 Msps each, two samples per
clock at 307.2 MHz, with a generalized memory polynomial (GMP) actuator of 12
interpolated LUT branches per chain. Identification runs in hardware by
iterative learning control (ILC) on a shared, noisy observation receiver,
coherent averaging and least squares, and a new coefficient set only goes
live after a verification capture shows it is better than the live one. The
Small-cell build has two chains, a memoryless LUT, a 10-bit observation port
and a bin fitter in place of the correlator and solver.

```
 CFR pairs ─►┌──────────────── ozk_actuator, one per chain ───────────────┐─► DAC pairs
             │ source mux, CORDIC |x|, tap line, 12 LUT branches, adder    │
             │ tree, bypass, peak limiter                                  │
             └────▲──────────────────▲─────────────────────┬──────────────┘
       playback   │ shadow writes,   │ arm, ack            │ chain input tap
  ┌───────────────┴───┐  ┌───────────┴─────────┐  ┌────────▼───────────────────┐
  │ ozk_ilc           │◄►│ ozk_capture_mem     │◄►│ ozk_observation            │◄─ ORx pairs
  │ playback, passes  │  │ REF, PLAY x2, OBS x2│  │ steer, capture, checks,    │─► o_orx_sel
  └───────────────────┘  └──────────▲──────────┘  │ delay search, conditioning │
                                    │             └────────────────────────────┘
  ┌────────────────┐   ┌────────────┴───┐   ┌──────────────────────────────┐
  │ ozk_correlator │──►│ ozk_solver     │──►│ ozk_lut_gen, ozk_bank_mgr     │
  └────────────────┘   └────────────────┘   └──────────────────────────────┘
  ozk_seq and ozk_regs (APB4, one interrupt) start and watch every unit
```

## Features

- Four chains (Macro) or two (Small-cell), one pair per clock per chain, no
  backpressure, fixed forward latency of 28 clocks in every mode.
- 12 GMP branches per chain, each a 64-node complex LUT interpolated on a
  CORDIC magnitude, with per-branch delay and lag, double-banked and swapped
  per pair at a frame strobe, with a strobe timeout.
- Peak limiter on every output with a rounded-down reciprocal square root and
  an exact guard stage.
- Capture memory of one-port RAMs (REF, two PLAY buffers, two OBS banks) on a
  fixed four-slot schedule, averaged captures up to L = 64 over N up to 8,192.
- ILC with the linear and instantaneous-gain learning laws, clipping to the PA
  maximum input, divergence detection that halves the step and then aborts.
- Correlator of 64 complex MAC lanes and an FP32 Cholesky solver with diagonal
  loading, condition and coefficient-norm checks.
- Bank manager with empty, loaded and committed banks, trial, commit and
  rollback, and APB4 registers with an error log and one interrupt.

The methods are those of "Iterative Learning Control for RF Power Amplifier
Linearization" (sections III and IV) and, for amplitude thresholding and the
slope-scaled update of the Small-cell build, "Memoryless Polynomial Adaptive
Predistortion" (section 3).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog sources, one module per file, and the file lists ozk_dpd_macro.f and ozk_dpd_small.f |
| dv/ | testbenches, plant models, the Python reference model, test inputs (dv/tests/cases), mutant table |
| doc/ | specification and design documents in reStructuredText, starting with the interface specification |
| syn/ | synthesis configuration and constraints for the OpenROAD flow on ASAP7 |
| sw/ | C register header |
| scripts/ | generators of constant tables and the register header, test and mutant runners |

## Running

The test command is

```
make lint test elab coverage formal mutants-eqy mutants
```

which is what `.ci/run` runs after installing the Python packages it needs
(scipy 1.16.3 and py3gpp 0.6.0, pinned). `make coverage` reports the coverage
data that `make test` left and must follow it. `make formal` runs the
SymbiYosys proofs. `make mutants-eqy` proves the mutants that are marked
equivalent with eqy, each beside a control fault that it must reject, and
`make mutants` runs every mutant row against its tests. `make synth` synthesizes and times a design on ASAP7 with
the stock OpenROAD flow from a folder outside the repository. Tools expected
on the path are Verilator 5.052 with verilator_coverage, slang, Verible, Yosys
with read_slang, SymbiYosys with bitwuzla and yices, and the OpenROAD flow
scripts in `$FLOW_HOME`.

## Measured results

Every figure below names the make target that measured it. Figures were
measured on the Macro build unless the target says otherwise. The alignment
is estimated by the block itself wherever the target name contains `align`,
`clocks` or `peak`, and programmed from the plant in the other
identification tests.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| actuator NMSE against a double-precision model of the same LUTs | -60 dB or better | -64.2 dB (unit), -60.8 dB (top level after identification), -78.9 dB (Small-cell) | `test-actuator_nmse`, `test-identify_bitexact`, `test-small_identify` |
| forward latency | at most 32 clocks | 28 clocks in every chain and mode of both builds | `test-actuator_bitexact`, `test-top_bypass`, `test-small_swaps` |
| closed-loop NMSE at 40 dB ORx SNR (K = 6, L = 8), alignment programmed | -40 dB or better | -57.7 dB linear law, -57.7 dB gain law, -67.9 dB Small-cell | `test-identify_linear`, `test-identify_gain`, `test-small_identify` |
| closed-loop NMSE at 40 dB ORx SNR, alignment estimated, scored at the plant's true delay | -40 dB or better | -56.6 dB (-45.8 dB with the peak at full scale, -58.5 dB with the peak 20 dB below it) | `test-identify_align_loop40`, `test-identify_peak_full`, `test-identify_peak_backoff` |
| closed-loop NMSE at 20 dB ORx SNR, L = 64, alignment estimated, both builds | at most 3 dB worse than the same job at 40 dB without averaging (L = 1) | Macro -54.3 dB, 2.3 dB worse than a 40 dB run with L = 8 (a stricter comparison). Small-cell build not measured | `test-identify_align_loop20` |
| identification of one chain, N = 8,192, K = 8, L = 16, alignment estimated | at most 800,000 clocks | 736,118 clocks | `test-identify_clocks` |
| averaging gain on noise only, L = 1 to 64 | 10 log10(L) within 0.5 dB | worst deviation 0.057 dB, 18.11 dB at L = 64 | `test-identify_noise_gain` |
| fractional delay estimate over [0, 1), Macro build, carrier of 100 MHz or wider, N = 2,048, L = 1, 40 dB ORx SNR | 0.0015 samples rms and every estimate within 0.008 samples, on signals that repeat in N and on those that do not (a figure of the design, as the requirements set none) | Every run named here plays a signal that repeats in N. The error was +0.00175 samples worst and 0.0007 rms of 144 estimates on a flat 100 MHz tone carrier (`test-identify_align_carrier`), 0.0020 samples worst and 0.0008 rms of 20 fractions on a 100 MHz NR carrier (`test-identify_align_sweep`), and 0.0009 samples worst at the unit level (`test-observation_align`). No make target measures a signal that does not repeat in N (see Known issues). Narrower signals get a larger error: -0.024 samples worst of 48 (0.011 rms) on a 40 MHz tone carrier, 0.020 of the sample rate RMS (`measure-identify_align_narrow`). The Small-cell build with its 10-bit ORx is not held to this figure, and on the same sweep it measured +0.0020 samples worst of 144 (`measure-small_align_carrier`) | `test-identify_align_carrier`, `test-identify_align_sweep`, `test-observation_align`, `measure-identify_align_narrow`, `measure-small_align_carrier` |
| tracking through PA drift, mu = 1 | restored | within 3 dB of the figure before the drift in 3 rounds, at 60 dB and at 40 dB ORx SNR | `test-track_drift`, `test-track_drift_gain2`, `test-track_drift_snr40` |
| solver and LUT generator | at most 35,000 clocks | 16,043 clocks worst | `test-solver_unit` |
| one actuator at 307.2 MHz, ASAP7 slow corner | no negative slack | +1,628.9 ps, 892,819 cells after synthesis, reset paths timed (+2,084.3 ps worst) | `synth` |
| every other unit at 307.2 MHz, ASAP7 slow corner | no negative slack | +877.1 ps worst (register block), every unit with its reset paths timed, on a commit since which its RTL has not changed (Sign-off, Unit timing); observation unit +1,069.6 ps | `synth SYNTH_DESIGN=<unit>` |
| Small-cell build at 307.2 MHz, ASAP7 slow corner | no negative slack | +889.9 ps after synthesis with the reset paths timed (observation unit), top level +1,207.9 ps against the unit models, hold +35.9 ps, 1,338,639 cells, 46 RAM macros, on the RTL before the last ILC change (ILC unit timed again since, +1,462.5 ps) | `synth-small` (its steps run one at a time) |
| full Macro build at 307.2 MHz, ASAP7 slow corner | no negative slack | +818.8 ps after synthesis, timed hierarchically against unit models with the reset paths timed, hold +32.7 ps, 5,664,806 cells, 51 RAM macros, on the RTL before the last ILC change (ILC unit timed again since, +1,462.5 ps) | `synth-macro` (its steps run one at a time) |
| line and branch coverage of the RTL, per build | 90 % of lines and of branches | Macro 97.4 % and 97.1 %, Small-cell 97.0 % and 97.3 %, on the full suite (the observation unit testbench is built without coverage, see Known issues) | `coverage` |
| cover points of the test plan | every point hit | Macro 85 of 85 and Small-cell 82 of 82 on the same runs | `coverage` |
| LUT generator laid out at 307.2 MHz, ASAP7 slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | not finished: stopped in detailed routing on a loaded machine; after global routing +1,571.1 ps setup at WC, +18.0 ps hold at BC, reset paths timed | `pnr SYNTH_DESIGN=lut_gen` |
| mutants, 30 drawn one-line faults and 3 put back | each killed by a test or proved equivalent by eqy, at most two waived | 30 killed, M05 and M18 proved equivalent by eqy (each beside a control fault that eqy rejects), M17 waived on its written argument | `mutants`, `mutants-eqy` |
| LUT generator netlist from x in Icarus | control outputs known after reset, every LUT entry bit-exact with the NumPy model | passes on the synthesized netlist of its layout | `netlist-lut_gen` |

Synthesis runs outside CI (`make synth`, `make synth-units`, `make
synth-macro`, `make synth-small`), and unit and full-build timing are listed
in the sign-off document (Sign-off, Unit timing and Full build).
The full Macro build is synthesized unit by unit and its top level is timed
against the unit models, because one netlist of the whole build does not fit
in memory. Layout (`make pnr`) and the gate-level test (`make netlist-lut_gen`)
also run outside CI, and only the LUT generator has been laid out so far.
The runs are listed in the sign-off document (Sign-off, Layout). Both builds
identify and track at the top level. Known issues are listed in the known
issues document (Known issues).

## Packages

The reference model uses NumPy and SciPy, and the test waveforms come from
py3gpp. All three are served by PyPI and installed by `.ci/run` at pinned
versions.
