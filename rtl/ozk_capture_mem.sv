module ozk_capture_mem
  import ozk_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cap_req_t [CAP_CLIENTS-1:0] i_req,
    output cap_rsp_t [CAP_CLIENTS-1:0] o_rsp,
    output logic     [            1:0] o_slot
);

  localparam int MEMS = 5;
  localparam int MEM_W = 3;
  localparam int BACKGROUND_CLIENTS = 2;
  localparam int MEM_WIDTH[MEMS] = '{REF_WORD_W, PLAY_WORD_W, PLAY_WORD_W, OBS_WORD_W, OBS_WORD_W};

  // slot owners of every memory in slots 0 to 2, slot 3 is arbitrated
  function automatic cap_client_e slot_owner(cap_mem_e mem, logic [1:0] slot);
    cap_client_e owner;
    owner = CLIENT_APB;
    case (mem)
      CAP_MEM_REF:
      case (slot)
        2'd0: owner = CLIENT_PLAYBACK;
        2'd1: owner = CLIENT_CAPTURE_WR;
        default: owner = CLIENT_COND_REF;
      endcase
      CAP_MEM_PLAY0, CAP_MEM_PLAY1:
      case (slot)
        2'd0: owner = CLIENT_PLAYBACK;
        2'd1: owner = CLIENT_COND_PLAY;
        default: owner = CLIENT_PASS_WR;
      endcase
      default:
      case (slot)
        2'd0: owner = CLIENT_CAPTURE_RD;
        2'd1: owner = CLIENT_CAPTURE_WR;
        default: owner = CLIENT_COND_OBS;
      endcase
    endcase
    return owner;
  endfunction

  function automatic logic background(cap_client_e client);
    return client == CLIENT_APB || client == CLIENT_CORR;
  endfunction

  // Live captures write REF and OBS in the same slot, so the REF write of a
  // live capture comes through the capture read port, which is idle then.
  function automatic logic slot_allowed(cap_client_e client, cap_mem_e mem, logic [1:0] slot,
                                        logic we);
    logic allowed;
    allowed = 1'b0;
    if (slot == 2'(CAP_BACKGROUND_SLOT)) begin
      allowed = background(client);
    end else if (slot_owner(mem, slot) == client) begin
      allowed = we == (client == CLIENT_CAPTURE_WR || client == CLIENT_PASS_WR);
    end else if (mem == CAP_MEM_REF && slot == 2'd1 && client == CLIENT_CAPTURE_RD) begin
      allowed = we;
    end
    return allowed;
  endfunction

  function automatic logic may_access(cap_client_e client, cap_mem_e mem);
    logic allowed;
    allowed = 1'b0;
    for (int slot = 0; slot < CAP_SLOTS; slot++) begin
      allowed |= slot_allowed(client, mem, 2'(slot), 1'b0) |
          slot_allowed(client, mem, 2'(slot), 1'b1);
    end
    return allowed;
  endfunction

  logic [1:0] slot_r;
  logic [CAP_CLIENTS-1:0] gnt;
  logic [MEMS-1:0][CAP_CLIENTS-1:0] mem_gnt;
  logic [MEMS-1:0][BACKGROUND_CLIENTS-1:0] background_req;
  logic [MEMS-1:0][BACKGROUND_CLIENTS-1:0] background_gnt;
  logic [MEMS-1:0][BACKGROUND_CLIENTS-1:0] background_last_r;
  logic [MEMS-1:0] ram_en_r;
  logic [MEMS-1:0] ram_we_r;
  logic [MEMS-1:0][CAP_ADDR_W-1:0] ram_addr_r;
  logic [MEMS-1:0][OBS_WORD_W-1:0] ram_wdata_r;
  logic [MEMS-1:0][OBS_WORD_W-1:0] ram_rdata;
  logic [CAP_CLIENTS-1:0] read_gnt;
  logic [CAP_CLIENTS-1:0] read_pipe_r[CAP_RD_LATENCY];
  logic [MEM_W-1:0] read_mem_r[CAP_CLIENTS][CAP_RD_LATENCY];

  // slot counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 2'd1;
    end
  end

  assign o_slot = slot_r;

  // background round robin per memory
  localparam cap_client_e BACKGROUND_CLIENT[BACKGROUND_CLIENTS] = '{CLIENT_APB, CLIENT_CORR};

  for (genvar m = 0; m < MEMS; m++) begin : g_arb
    for (genvar b = 0; b < BACKGROUND_CLIENTS; b++) begin : g_background
      assign background_req[m][b] = i_req[BACKGROUND_CLIENT[b]].req && i_req[BACKGROUND_CLIENT[b]].mem == cap_mem_e'(m);
    end

    // the client after the last one served has the highest priority
    always_comb begin
      background_gnt[m] = '0;
      if (slot_r == 2'(CAP_BACKGROUND_SLOT)) begin
        for (int offset = BACKGROUND_CLIENTS; offset >= 1; offset--) begin
          for (int b = 0; b < BACKGROUND_CLIENTS; b++) begin
            if (background_last_r[m][(b+BACKGROUND_CLIENTS-offset)%BACKGROUND_CLIENTS] && background_req[m][b]) begin
              background_gnt[m] = '0;
              background_gnt[m][b] = 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        background_last_r[m] <= BACKGROUND_CLIENTS'(1) << (BACKGROUND_CLIENTS - 1);
      end else if (|background_gnt[m]) begin
        background_last_r[m] <= background_gnt[m];
      end
    end

    // streaming owners
    always_comb begin
      mem_gnt[m] = '0;
      for (int c = 0; c < CAP_CLIENTS; c++) begin
        if (i_req[c].req && i_req[c].mem == cap_mem_e'(m)
            && slot_r != 2'(CAP_BACKGROUND_SLOT)
            && slot_allowed(
                cap_client_e'(c), cap_mem_e'(m), slot_r, i_req[c].we
            )) begin
          mem_gnt[m][c] = 1'b1;
        end
      end
      for (int b = 0; b < BACKGROUND_CLIENTS; b++) begin
        if (background_gnt[m][b]) begin
          mem_gnt[m][BACKGROUND_CLIENT[b]] = 1'b1;
        end
      end
    end

    // registered memory inputs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_en_r[m] <= 1'b0;
      end else begin
        ram_en_r[m] <= |mem_gnt[m];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int c = 0; c < CAP_CLIENTS; c++) begin
        if (mem_gnt[m][c]) begin
          ram_we_r[m] <= i_req[c].we;
          ram_addr_r[m] <= i_req[c].addr;
          ram_wdata_r[m] <= i_req[c].wdata;
        end
      end
    end

    ozk_ram_sp #(
        .DEPTH(CAP_WORDS),
        .WIDTH(MEM_WIDTH[m])
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en_r[m]),
        .i_we   (ram_we_r[m]),
        .i_addr (ram_addr_r[m]),
        .i_wdata(ram_wdata_r[m][MEM_WIDTH[m]-1:0]),
        .o_rdata(ram_rdata[m][MEM_WIDTH[m]-1:0])
    );

    if (MEM_WIDTH[m] < OBS_WORD_W) begin : g_pad
      assign ram_rdata[m][OBS_WORD_W-1:MEM_WIDTH[m]] = '0;
    end
  end

  // grants and read returns
  always_comb begin
    gnt = '0;
    for (int m = 0; m < MEMS; m++) begin
      gnt |= mem_gnt[m];
    end
    for (int c = 0; c < CAP_CLIENTS; c++) begin
      read_gnt[c] = gnt[c] && !i_req[c].we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CAP_RD_LATENCY; stage++) begin
        read_pipe_r[stage] <= '0;
      end
    end else begin
      read_pipe_r[0] <= read_gnt;
      for (int stage = 1; stage < CAP_RD_LATENCY; stage++) begin
        read_pipe_r[stage] <= read_pipe_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CAP_CLIENTS; c++) begin
      if (read_gnt[c]) begin
        read_mem_r[c][0] <= i_req[c].mem;
      end
      for (int stage = 1; stage < CAP_RD_LATENCY; stage++) begin
        read_mem_r[c][stage] <= read_mem_r[c][stage-1];
      end
    end
  end

  // read data is selected only among the memories a client can reach, so
  // the unused legs of each return mux fold away
  always_comb begin
    for (int c = 0; c < CAP_CLIENTS; c++) begin
      o_rsp[c].gnt = gnt[c];
      o_rsp[c].rvalid = read_pipe_r[CAP_RD_LATENCY-1][c];
      o_rsp[c].rdata = '0;
      for (int m = 0; m < MEMS; m++) begin
        if (may_access(
                cap_client_e'(c), cap_mem_e'(m)
            ) && read_mem_r[c][CAP_RD_LATENCY-1] == MEM_W'(m)) begin
          o_rsp[c].rdata |= ram_rdata[m];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [CAP_CLIENTS-1:0] req_vec;
  always_comb begin
    for (int c = 0; c < CAP_CLIENTS; c++) begin
      req_vec[c] = i_req[c].req;
    end
  end

  // one access per memory and clock
  for (genvar m = 0; m < MEMS; m++) begin : g_sva_mem
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mem_gnt[m]));

    // a background request waits for at most two other grants
    for (genvar b = 0; b < BACKGROUND_CLIENTS; b++) begin : g_fair
      a_round_robin :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          background_req[m][b] && slot_r == 2'(CAP_BACKGROUND_SLOT) |-> ##[0:2*CAP_SLOTS] background_gnt[m][b]);
    end
  end

  for (genvar c = 0; c < CAP_CLIENTS; c++) begin : g_sva_client
    a_gnt_needs_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt[c] |-> req_vec[c]);

    a_valid_mem :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[c].req |-> i_req[c].mem inside {CAP_MEM_REF, CAP_MEM_PLAY0, CAP_MEM_PLAY1,
                                                CAP_MEM_OBS0, CAP_MEM_OBS1});

    a_in_slot_map :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[c].req |-> background(
        cap_client_e'(c)
    ) || slot_allowed(
        cap_client_e'(c), i_req[c].mem, 2'd0, i_req[c].we
    ) || slot_allowed(
        cap_client_e'(c), i_req[c].mem, 2'd1, i_req[c].we
    ) || slot_allowed(
        cap_client_e'(c), i_req[c].mem, 2'd2, i_req[c].we
    ));

    a_held_until_gnt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[c].req && !gnt[c] |=> i_req[c].req && $stable(
        i_req[c].mem
    ) && $stable(
        i_req[c].addr
    ) && $stable(
        i_req[c].we
    ) && $stable(
        i_req[c].wdata
    ));
  end
`endif

endmodule
