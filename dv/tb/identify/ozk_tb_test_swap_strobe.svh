`include "ozk_tb_corner_tasks.svh"

  // DPD enable and disable written so that the arm falls on every clock from
  // 8 before to 8 after a slot strobe. Each output pair is classed as bypass
  // (both lanes equal the input pair of ACT_LATENCY clocks earlier) or bank
  // (both differ), from lanes of at least 1024 in |I| + |Q|.
  localparam int PAIR_WEAK = 0;
  localparam int PAIR_BYPASS = 1;
  localparam int PAIR_BANK = 2;
  localparam int PAIR_MIXED = 3;
  localparam int STRONG_LANE = 1024;

  typedef struct {
    longint unsigned input_cycle;
    bit slot;
    int kind;
  } classed_pair_t;
  classed_pair_t classed[$];
  bit classing;

  function automatic int lane_kind(iq_t in, iq_t out);
    if ((in.i < 0 ? -int'(in.i) : int'(in.i)) + (in.q < 0 ? -int'(in.q) : int'(in.q)) < STRONG_LANE) begin
      return PAIR_WEAK;
    end
    return in == out ? PAIR_BYPASS : PAIR_BANK;
  endfunction

  task automatic class_pairs();
    pair_t history[64];
    bit valid_history[64];
    bit slot_history[64];
    int first;
    int second;
    int kind;
    forever begin
      @(negedge clk);
      history[cycle%64] = tx_pair[chain];
      valid_history[cycle%64] = tx_valid[chain];
      slot_history[cycle%64] = tx_slot[chain] && tx_valid[chain];
      if (classing && dac_valid[chain] && valid_history[(cycle-ACT_LATENCY)%64]) begin
        first = lane_kind(history[(cycle-ACT_LATENCY)%64][0], dac_pair[chain][0]);
        second = lane_kind(history[(cycle-ACT_LATENCY)%64][1], dac_pair[chain][1]);
        if (first == PAIR_WEAK) kind = second;
        else if (second == PAIR_WEAK || second == first) kind = first;
        else kind = PAIR_MIXED;
        classed.push_back('{input_cycle: cycle - ACT_LATENCY, slot: slot_history[(cycle-ACT_LATENCY)%64],
                            kind: kind});
      end
    end
  endtask

  task automatic test_swap_strobe();
    localparam int OFFSETS = 8;
    localparam int SLOT_PAIRS = 64;
    longint unsigned strobe;
    longint unsigned target;
    longint unsigned flip;
    longint unsigned call;
    int write_clocks;
    int latency_low;
    int latency_high;
    int toggles;
    int old_kind;
    int new_kind;
    bit enable;
    bit found;
    logic [31:0] status;
    bring_up(2048, 0, 2, 1'b0, 1'b1, 40.0, 40, 1.0);
    relax_norm_limit();
    reg_write(REG_MARGIN, 32'(MARGIN_ONE));
    commit_reference();
    tracing = 1'b0;
    if (driver[chain].slot_pairs != SLOT_PAIRS || driver[chain].valid_percent != 100) begin
      $fatal(1, "traffic must be fully valid with a strobe every %0d pairs", SLOT_PAIRS);
    end

    // clocks from the call of a register write to its completion
    @(posedge clk);
    call = cycle;
    reg_write(REG_IRQ_ENABLE, 32'h3);
    write_clocks = int'(u_apb.last_done - call);

    classing = 1'b1;
    fork
      class_pairs();
    join_none
    latency_low = -1000000;
    latency_high = 1000000;
    toggles = 0;
    enable = 1'b1;
    for (int offset = -OFFSETS; offset <= OFFSETS; offset++) begin
      for (int direction = 0; direction < 2; direction++) begin
        enable = !enable;

        // previous change complete
        do begin
          chain_status(status);
          repeat (8) @(posedge clk);
        end while (status[15] || status[13:12] != TRIAL_IDLE || status[16] ||
                   sel_e'(status[1:0]) != (enable ? SEL_BYPASS : SEL_BANK0));

        // next strobe far enough ahead for the write
        strobe = 0;
        while (strobe == 0) begin
          @(negedge clk);
          if (tx_slot[chain] && tx_valid[chain]) strobe = cycle + 2 * SLOT_PAIRS;
        end
        target = longint'(strobe) + longint'(offset);
        classed.delete();
        while (cycle + longint'(write_clocks) < target) @(posedge clk);
        reg_write(chain_reg(chain, CH_CTRL), {31'h0, enable});
        if (u_apb.last_done != target) begin
          fail($sformatf("write meant to complete at %0d completed at %0d", target, u_apb.last_done));
        end
        target = u_apb.last_done;
        repeat (4 * SLOT_PAIRS) @(posedge clk);

        // the first pair of the new selection, everything before it old
        old_kind = enable ? PAIR_BYPASS : PAIR_BANK;
        new_kind = enable ? PAIR_BANK : PAIR_BYPASS;
        found = 1'b0;
        flip = 0;
        foreach (classed[n]) begin
          if (classed[n].kind == PAIR_MIXED) begin
            fail($sformatf("offset %0d: output pair of input clock %0d mixes bypass and bank", offset,
                           classed[n].input_cycle));
          end else if (!found && classed[n].kind == new_kind) begin
            found = 1'b1;
            flip = classed[n].input_cycle;
            if (!classed[n].slot) begin
              fail($sformatf("offset %0d: %s starts at input clock %0d, which has no slot strobe", offset,
                             enable ? "bank" : "bypass", flip));
            end
          end else if (found && classed[n].kind == old_kind) begin
            fail($sformatf("offset %0d: %s pair at input clock %0d after the flip at %0d", offset,
                           enable ? "bypass" : "bank", classed[n].input_cycle, flip));
          end
        end
        if (!found) begin
          fail($sformatf("offset %0d: no flip to %s within %0d clocks", offset, enable ? "bank" : "bypass",
                         4 * SLOT_PAIRS));
          continue;
        end
        info("flip", $sformatf("%0d %0d %0d %0d %0d", offset, enable, target, flip, strobe));

        // the flip strobe is the first after the arm, so the arm latency lies
        // between the strobe before it and the flip strobe itself
        if (int'(flip) - SLOT_PAIRS - int'(target) > latency_low) latency_low = int'(flip) - SLOT_PAIRS - int'(target);
        if (int'(flip) - int'(target) - 1 < latency_high) latency_high = int'(flip) - int'(target) - 1;
        toggles++;
      end
    end
    classing = 1'b0;
    info("arm_latency", $sformatf("%0d %0d", latency_low, latency_high));
    if (latency_low > latency_high) begin
      fail($sformatf("no single arm latency explains the %0d flips, bounds %0d and %0d", toggles,
                     latency_low, latency_high));
    end
    finish($sformatf("%0d enable and disable writes from %0d to %0d clocks around a strobe, every flip at a strobe, arm latency from %0d to %0d clocks",
                     toggles, -OFFSETS, OFFSETS, latency_low, latency_high), 1'b0);
  endtask
