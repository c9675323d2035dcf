module ozk_tb_apb_master #(
    parameter int MAX_WAIT = 64
) (
    input logic i_clk,
    input longint unsigned i_cycle,
    output logic o_psel,
    output logic o_penable,
    output logic o_pwrite,
    output logic [15:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [3:0] o_pstrb,
    output logic [2:0] o_pprot,
    input logic [31:0] i_prdata,
    input logic i_pready,
    input logic i_pslverr
);

  int errors;
  int accesses;
  int last_waits;
  int worst_waits;
  bit last_error;
  bit trace;
  longint unsigned last_done;

  initial begin
    errors = 0;
    accesses = 0;
    last_waits = 0;
    worst_waits = 0;
    last_error = 1'b0;
    last_done = 0;
    trace = $test$plusargs("APB_TRACE");
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // Signals change on the falling edge, half a clock before the slave
  // samples them, because two nonblocking drives of PSEL on one rising edge
  // (the end of one access and the start of the next) do not resolve in
  // program order here. A call made on a rising edge therefore presents its
  // setup phase in the cycle that edge starts.
  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waits;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : 32'h0BAD_F00D;
    o_pstrb = write ? strb : 4'h0;
    o_pprot = 3'b010;
    @(negedge i_clk);
    o_penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (i_pready) break;
      waits++;
      if (waits > MAX_WAIT) begin
        errors++;
        $display("error: APB %s 0x%04h has no PREADY after %0d wait states",
                 write ? "write" : "read", addr, MAX_WAIT);
        break;
      end
    end
    rdata = i_prdata;
    slverr = i_pslverr;
    last_waits = waits;
    if (waits > worst_waits) worst_waits = waits;
    last_error = slverr;
    last_done  = i_cycle + 1;
    accesses++;
    if (trace) begin
      $display("apb %s 0x%04h data 0x%08h strobe %b slverr %0d waits %0d done %0d",
               write ? "write" : "read", addr, write ? wdata : rdata, strb, slverr, waits,
               last_done);
    end
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit slverr;
    access (1'b1, addr, data, strb, unused, slverr);
    if (slverr != expect_error) begin
      errors++;
      $display("error: APB write 0x%04h = 0x%08h strobe %b, PSLVERR %0d, expected %0d", addr, data,
               strb, slverr, expect_error);
    end
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      input bit expect_error = 1'b0);
    bit slverr;
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr != expect_error) begin
      errors++;
      $display("error: APB read 0x%04h, PSLVERR %0d, expected %0d", addr, slverr, expect_error);
    end
  endtask

  // Holds a write in its access phase for a number of clocks, for a slave in
  // reset, and returns how many of them had PREADY high.
  task automatic hold_write(input logic [15:0] addr, input logic [31:0] data, input int clocks,
                            output int ready_clocks);
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = 1'b1;
    o_paddr = addr;
    o_pwdata = data;
    o_pstrb = 4'hF;
    o_pprot = 3'b010;
    ready_clocks = 0;
    for (int n = 0; n < clocks; n++) begin
      @(posedge i_clk);
      if (i_pready && n > 0) ready_clocks++;
      @(negedge i_clk);
      o_penable = 1'b1;
    end
    o_psel = 1'b0;
    o_penable = 1'b0;
  endtask

  // Queued transfers run back to back, each setup phase in the clock right
  // after the previous access completes, as APB4 allows.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } transfer_t;

  transfer_t queue[$];
  logic [31:0] queue_rdata[$];
  bit queue_slverr[$];
  longint unsigned queue_done[$];

  function automatic void queue_write(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb = 4'hF);
    queue.push_back('{write: 1'b1, addr: addr, data: data, strb: strb});
  endfunction

  function automatic void queue_read(input logic [15:0] addr);
    queue.push_back('{write: 1'b0, addr: addr, data: 32'h0, strb: 4'h0});
  endfunction

  // results land in queue_rdata, queue_slverr and queue_done, in queue order
  task automatic run_queue();
    int waits;
    queue_rdata.delete();
    queue_slverr.delete();
    queue_done.delete();
    @(negedge i_clk);
    foreach (queue[n]) begin
      o_psel = 1'b1;
      o_penable = 1'b0;
      o_pwrite = queue[n].write;
      o_paddr = queue[n].addr;
      o_pwdata = queue[n].write ? queue[n].data : 32'h0BAD_F00D;
      o_pstrb = queue[n].write ? queue[n].strb : 4'h0;
      o_pprot = 3'b010;
      @(negedge i_clk);
      o_penable = 1'b1;
      waits = 0;
      forever begin
        @(posedge i_clk);
        if (i_pready) break;
        waits++;
        if (waits > MAX_WAIT) begin
          errors++;
          $display("error: queued APB transfer %0d to 0x%04h has no PREADY after %0d wait states",
                   n, queue[n].addr, MAX_WAIT);
          break;
        end
      end
      queue_rdata.push_back(i_prdata);
      queue_slverr.push_back(i_pslverr);
      queue_done.push_back(i_cycle + 1);
      last_waits = waits;
      if (waits > worst_waits) worst_waits = waits;
      last_error = i_pslverr;
      last_done  = i_cycle + 1;
      accesses++;
      if (trace) begin
        $display("apb queued %s 0x%04h data 0x%08h strobe %b slverr %0d waits %0d done %0d",
                 queue[n].write ? "write" : "read", queue[n].addr,
                 queue[n].write ? queue[n].data : i_prdata, queue[n].strb, i_pslverr, waits,
                 last_done);
      end
      @(negedge i_clk);
    end
    o_psel = 1'b0;
    o_penable = 1'b0;
    queue.delete();
  endtask

  task automatic idle(int clocks);
    repeat (clocks) @(posedge i_clk);
  endtask

endmodule
