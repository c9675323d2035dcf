[tasks]
steering

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL ozk_pkg.sv ozk_ram_macro.sv ozk_ram_sp.sv ozk_select_ctrl.sv ozk_cordic_mag.sv ozk_tap_line.sv ozk_lut_branch.sv ozk_adder_tree.sv ozk_peak_limiter.sv ozk_actuator.sv ozk_bank_mgr.sv ozk_bank_swap_formal.sv --top ozk_bank_swap_formal
prep -flatten -top ozk_bank_swap_formal

[files]
rtl/ozk_pkg.sv
rtl/ozk_ram_macro.sv
rtl/ozk_ram_sp.sv
rtl/ozk_select_ctrl.sv
rtl/ozk_cordic_mag.sv
rtl/ozk_tap_line.sv
rtl/ozk_lut_branch.sv
rtl/ozk_adder_tree.sv
rtl/ozk_peak_limiter.sv
rtl/ozk_actuator.sv
rtl/ozk_bank_mgr.sv
dv/formal/bank_swap/ozk_bank_swap_formal.sv
