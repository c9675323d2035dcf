[tasks]
kind

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ozk_pkg.sv ozk_select_ctrl.sv ozk_select_ctrl_formal.sv --top ozk_select_ctrl_formal
prep -top ozk_select_ctrl_formal

[files]
rtl/ozk_pkg.sv
rtl/ozk_select_ctrl.sv
dv/formal/select_ctrl/ozk_select_ctrl_formal.sv
