[tasks]
bound
outcome

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
bound: read_slang -D FORMAL ozk_pkg.sv ozk_word_pack.sv ozk_obs_capture.sv ozk_obs_capture_formal.sv --top ozk_obs_capture_formal
outcome: read_slang -D FORMAL -D ONE_OUTCOME ozk_pkg.sv ozk_word_pack.sv ozk_obs_capture.sv ozk_obs_capture_formal.sv --top ozk_obs_capture_formal
prep -top ozk_obs_capture_formal

[files]
rtl/ozk_pkg.sv
rtl/ozk_word_pack.sv
rtl/ozk_obs_capture.sv
dv/formal/capture/ozk_obs_capture_formal.sv
