module ozk_regs_window
  import ozk_pkg::*;
#(
    parameter int CHAINS = MACRO_CHAINS,
    parameter int LUT_RD_LATENCY = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_access,
    input  logic i_write,
    input  logic i_refused,
    input  logic i_theta,
    input  logic i_lut,
    input  logic i_cap,
    output logic o_first,
    output logic o_ready,

    output logic  o_theta_read,
    input  fp32_t i_theta_rdata,

    output logic o_lut_read,
    input logic [CHAIN_W-1:0] i_lut_chain,
    input logic i_lut_empty,
    input lut_entry_t [CHAINS-1:0] i_lut_rd_data,

    input logic i_slope,
    output logic o_slope_read,
    input logic i_slope_valid,
    input logic [BIN_SLOPE_W-1:0] i_slope_rd_data,

    input cap_mem_e i_cap_mem,
    input logic [CAP_ADDR_W-1:0] i_cap_addr,
    input logic [2:0] i_cap_slot,
    input logic i_cap_part,
    input logic [SAMPLE_W-1:0] i_cap_value,
    output cap_req_t o_cap_req,
    input cap_rsp_t i_cap_rsp,
    output logic o_ref_written,

    output logic o_data_valid,
    output logic [31:0] o_data
);

  localparam int LUT_WAIT_W = $clog2(LUT_RD_LATENCY + 1);
  localparam int BASE_W = $clog2(OBS_WORD_W);

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_THETA,
    WIN_LUT,
    WIN_CAP_READ,
    WIN_CAP_DATA,
    WIN_CAP_WRITE,
    WIN_SLOPE,
    WIN_DONE
  } window_e;

  window_e window_r, window_nxt;
  logic [LUT_WAIT_W-1:0] lut_wait_r, lut_wait_nxt;
  logic lut_empty_r;
  logic slope_valid_r;
  logic cap_write_r;
  logic [OBS_WORD_W-1:0] cap_word_r, cap_word_nxt;

  logic start_cap;
  logic start_wait;

  assign o_first = i_access && window_r == WIN_IDLE;
  assign o_theta_read = o_first && i_theta && !i_write;
  assign o_lut_read = o_first && i_lut && !i_write;
  assign o_slope_read = o_first && i_slope && !i_write && !i_refused;
  assign start_cap = o_first && i_cap && !i_refused;
  assign start_wait = o_theta_read || o_lut_read || o_slope_read || start_cap;
  assign o_ready = window_r == WIN_DONE || (window_r == WIN_IDLE && !start_wait);

  // sample of a capture word, sign-extended
  function automatic logic [31:0] cap_component(logic [OBS_WORD_W-1:0] word, cap_mem_e mem,
                                                logic [2:0] slot, logic part);
    logic [BASE_W-1:0] base;
    case (mem)
      CAP_MEM_REF: begin
        base = BASE_W'(2 * SAMPLE_W) * BASE_W'(slot) + (part ? '0 : BASE_W'(SAMPLE_W));
        return 32'(signed'(word[base+:SAMPLE_W]));
      end
      CAP_MEM_PLAY0, CAP_MEM_PLAY1: begin
        base = BASE_W'(2 * ADAPT_W) * BASE_W'(slot) + (part ? '0 : BASE_W'(ADAPT_W));
        return 32'(signed'(word[base+:ADAPT_W]));
      end
      default: begin
        base = BASE_W'(2 * ACC_W) * BASE_W'(slot) + (part ? '0 : BASE_W'(ACC_W));
        return 32'(signed'(word[base+:ACC_W]));
      end
    endcase
  endfunction

  function automatic logic [OBS_WORD_W-1:0] ref_replace(
      logic [OBS_WORD_W-1:0] word, logic [2:0] slot, logic part, logic [SAMPLE_W-1:0] value);
    logic [OBS_WORD_W-1:0] result;
    logic [BASE_W-1:0] base;
    base = BASE_W'(2 * SAMPLE_W) * BASE_W'(slot) + (part ? '0 : BASE_W'(SAMPLE_W));
    result = word;
    result[base+:SAMPLE_W] = value;
    return result;
  endfunction

  always_comb begin
    window_nxt = window_r;
    lut_wait_nxt = lut_wait_r;
    cap_word_nxt = cap_word_r;
    o_data_valid = 1'b0;
    o_data = '0;

    case (window_r)
      WIN_IDLE: begin
        if (o_theta_read) begin
          window_nxt = WIN_THETA;
        end else if (o_lut_read) begin
          window_nxt   = WIN_LUT;
          lut_wait_nxt = LUT_WAIT_W'(LUT_RD_LATENCY - 1);
        end else if (o_slope_read) begin
          window_nxt = WIN_SLOPE;
        end else if (start_cap) begin
          window_nxt = WIN_CAP_READ;
        end
      end
      WIN_THETA: begin
        o_data_valid = 1'b1;
        o_data = i_theta_rdata;
        window_nxt = WIN_DONE;
      end
      WIN_LUT: begin
        if (lut_wait_r == '0) begin
          o_data_valid = 1'b1;
          for (int c = 0; c < CHAINS; c++) begin
            if (i_lut_chain == CHAIN_W'(c) && !lut_empty_r) o_data = i_lut_rd_data[c];
          end
          window_nxt = WIN_DONE;
        end else begin
          lut_wait_nxt = lut_wait_r - LUT_WAIT_W'(1);
        end
      end
      WIN_SLOPE: begin
        o_data_valid = 1'b1;
        o_data = slope_valid_r ? 32'(i_slope_rd_data) : '0;
        window_nxt = WIN_DONE;
      end
      WIN_CAP_READ: begin
        if (i_cap_rsp.gnt) window_nxt = WIN_CAP_DATA;
      end
      WIN_CAP_DATA: begin
        if (i_cap_rsp.rvalid) begin
          if (cap_write_r) begin
            cap_word_nxt = ref_replace(i_cap_rsp.rdata, i_cap_slot, i_cap_part, i_cap_value);
            window_nxt   = WIN_CAP_WRITE;
          end else begin
            o_data_valid = 1'b1;
            o_data = cap_component(i_cap_rsp.rdata, i_cap_mem, i_cap_slot, i_cap_part);
            window_nxt = WIN_DONE;
          end
        end
      end
      WIN_CAP_WRITE: begin
        if (i_cap_rsp.gnt) window_nxt = WIN_DONE;
      end
      default: begin
        if (i_access) window_nxt = WIN_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r   <= WIN_IDLE;
      lut_wait_r <= '0;
    end else begin
      window_r   <= window_nxt;
      lut_wait_r <= lut_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_word_r <= cap_word_nxt;
    if (o_first) begin
      cap_write_r   <= i_write;
      lut_empty_r   <= i_lut_empty;
      slope_valid_r <= i_slope_valid;
    end
  end

  always_comb begin
    o_cap_req = '0;
    o_cap_req.req = window_r == WIN_CAP_READ || window_r == WIN_CAP_WRITE;
    o_cap_req.we = window_r == WIN_CAP_WRITE;
    o_cap_req.mem = i_cap_mem;
    o_cap_req.addr = i_cap_addr;
    o_cap_req.wdata = cap_word_r;
  end

  assign o_ref_written = window_r == WIN_CAP_WRITE && i_cap_rsp.gnt;

`ifndef SYNTHESIS
  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_r != WIN_IDLE && window_r != WIN_DONE |-> i_access);

  a_theta_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_theta_read |=> !o_ready ##1 o_ready);

  a_slope_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slope_read |=> !o_ready ##1 o_ready);

  a_lut_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_r == WIN_LUT |-> int'(lut_wait_r) < LUT_RD_LATENCY);

  a_cap_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_req.req && !i_cap_rsp.gnt |=> o_cap_req.req && $stable(
      o_cap_req.addr
  ) && $stable(
      o_cap_req.we
  ));
`endif

endmodule
