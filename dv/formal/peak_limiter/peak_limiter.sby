[tasks]
square_bound
clamp_factor
passed
clamped

[options]
mode prove
square_bound: depth 1
clamp_factor: depth 4
passed: depth 4
clamped: depth 4

[engines]
smtbmc bitwuzla

[script]
square_bound: read_slang -D FORMAL ozk_pkg.sv ozk_square_bound_formal.sv --top ozk_square_bound_formal
clamp_factor: read_slang -D FORMAL -D PROVE_CLAMP_FACTOR -D ASSUME_SQUARE_BOUND ozk_pkg.sv ozk_peak_limiter.sv ozk_square_bound_formal.sv ozk_peak_limiter_formal.sv --top ozk_peak_limiter_formal
passed: read_slang -D FORMAL -D ASSUME_SQUARE_BOUND ozk_pkg.sv ozk_peak_limiter.sv ozk_square_bound_formal.sv ozk_peak_limiter_formal.sv --top ozk_peak_limiter_formal
clamped: read_slang -D FORMAL -D PROVE_CLAMPED -D ASSUME_SQUARE_BOUND ozk_pkg.sv ozk_peak_limiter.sv ozk_square_bound_formal.sv ozk_peak_limiter_formal.sv --top ozk_peak_limiter_formal
square_bound: prep -top ozk_square_bound_formal
~square_bound: prep -flatten -top ozk_peak_limiter_formal
~square_bound: cutpoint w:u_dut.z5_r
~square_bound: opt_clean

[files]
rtl/ozk_pkg.sv
rtl/ozk_peak_limiter.sv
dv/formal/peak_limiter/ozk_square_bound_formal.sv
dv/formal/peak_limiter/ozk_peak_limiter_formal.sv
