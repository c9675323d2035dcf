[tasks]
guard

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ozk_pkg.sv ozk_peak_limiter.sv ozk_peak_limiter_formal.sv --top ozk_peak_limiter_formal
prep -top ozk_peak_limiter_formal

[files]
rtl/ozk_pkg.sv
rtl/ozk_peak_limiter.sv
dv/formal/peak_limiter/ozk_peak_limiter_formal.sv
