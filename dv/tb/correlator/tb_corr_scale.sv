module tb_corr_scale;
  import ozk_pkg::*;

  localparam int PEAKS = 1 << MAG_W;
  localparam int POWERS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic start;
  mag_t peak;
  coeff_map_t [COEFFS-1:0] coeff_map;
  logic done;
  col_shift_t [COEFFS-1:0] col_shift;

  ozk_corr_scale u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_peak     (peak),
      .i_coeff_map(coeff_map),
      .o_done     (done),
      .o_col_shift(col_shift)
  );

  // every peak value, one exponent per power in the expected table
  logic [7:0] expected[PEAKS*POWERS];
  int errors;

  initial begin
    col_shift_t got;
    $readmemh("scale_expected.hex", expected);
    for (int coeff = 0; coeff < COEFFS; coeff++) begin
      coeff_map[coeff] = '{enable: 1'b1, branch: '0, power: POWER_W'(coeff % POWERS)};
    end
    start = 1'b0;
    peak = '0;
    errors = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int value = 0; value < PEAKS; value++) begin
      peak  <= mag_t'(value);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      while (!done) @(posedge clk);
      for (int coeff = 0; coeff < COEFFS; coeff++) begin
        got = col_shift[coeff];
        if (8'(got) != expected[value*POWERS+coeff%POWERS]) begin
          if (errors < 10) begin
            $display("ERROR peak %0d power %0d: exponent %0d, expected %0d", value,
                     coeff % POWERS, got, $signed(expected[value*POWERS+coeff%POWERS]));
          end
          errors++;
        end
      end
      @(posedge clk);
    end
    $display("SCALE peaks %0d errors %0d", PEAKS, errors);
    $finish;
  end

endmodule
