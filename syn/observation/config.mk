UNIT_TOP = ozk_observation
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_fp_pkg.sv \
  ozk_farrow_pkg.sv \
  ozk_ram_macro.sv \
  ozk_ram_sp.sv \
  ozk_cordic_mag.sv \
  ozk_capture_mem.sv \
  ozk_word_pack.sv \
  ozk_obs_steer.sv \
  ozk_obs_capture.sv \
  ozk_obs_blank.sv \
  ozk_obs_reader.sv \
  ozk_farrow.sv \
  ozk_obs_gain.sv \
  ozk_obs_cond.sv \
  ozk_obs_slip.sv \
  ozk_obs_search_stream.sv \
  ozk_obs_search.sv \
  ozk_obs_accumulator.sv \
  ozk_obs_gain_est.sv \
  ozk_obs_refine.sv \
  ozk_observation.sv \
  ozk_recip_table.sv \
  ozk_recip.sv \
  ozk_seq_div.sv \
  ozk_fp_add.sv \
  ozk_fp_mul.sv \
  ozk_fp_rsqrt_seed.sv \
  ozk_fp_rsqrt.sv \
  ozk_fp_from_fixed.sv \
  ozk_fp_to_fixed.sv
RAM_MACROS = fakeram7_256x256 fakeram7_256x32

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
