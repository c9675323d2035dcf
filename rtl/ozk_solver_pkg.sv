package ozk_solver_pkg;

  import ozk_pkg::*;
  import ozk_fp_pkg::*;

  localparam logic [GRAM_ADDR_W-1:0] GRAM_RHS_BASE = GRAM_ADDR_W'(GRAM_TRIANGLE);
  localparam cfp32_t COMPLEX_ZERO = '{re: FP_ZERO, im: FP_ZERO};
  localparam cfp32_t COMPLEX_ONE = '{re: FP_ONE, im: FP_ZERO};

  // what a multiply-accumulate result is for
  typedef enum logic [3:0] {
    TAG_NONE,
    TAG_TRACE,
    TAG_LOADING,
    TAG_ROW,
    TAG_SCALE,
    TAG_COND_PARTIAL,
    TAG_COND,
    TAG_FORWARD_V,
    TAG_FORWARD_Y,
    TAG_BACK_V,
    TAG_BACK_X,
    TAG_TRACK,
    TAG_NORM
  } solver_tag_e;

  typedef enum logic [1:0] {
    B_ONE,
    B_RAM,
    B_HELD,
    B_VALUE
  } b_source_e;

  // one issue slot, operands resolved the clock after the RAM read
  typedef struct packed {
    logic valid;
    logic read;
    logic hold_b;
    logic balance;
    logic held_a;
    b_source_e b_source;
    logic first;
    logic last;
    logic conj_a;
    logic conj_b;
    logic negate;
    logic [COEFF_W-1:0] index;
    solver_tag_e tag;
    cfp32_t a_value;
    cfp32_t b_value;
    cfp32_t c;
  } solver_slot_t;

  localparam solver_slot_t IDLE_SLOT = '{
      valid: 1'b0,
      read: 1'b0,
      hold_b: 1'b0,
      balance: 1'b0,
      held_a: 1'b0,
      b_source: B_ONE,
      first: 1'b1,
      last: 1'b0,
      conj_a: 1'b0,
      conj_b: 1'b0,
      negate: 1'b0,
      index: '0,
      tag: TAG_NONE,
      a_value: COMPLEX_ZERO,
      b_value: COMPLEX_ZERO,
      c: COMPLEX_ZERO
  };

  localparam int SOLVER_POSITION_W = COEFF_W + 2;
  localparam int SOLVER_GAP_W = $clog2(FP_CMAC_ACC_GAP + 1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_TRACE,
    ST_TRACE_WAIT,
    ST_LOADING_WAIT,
    ST_ROW,
    ST_ROW_DRAIN,
    ST_PIVOT,
    ST_DIAGONAL,
    ST_SCALE,
    ST_SCALE_WAIT,
    ST_COND_WAIT,
    ST_COND_CHECK,
    ST_FORWARD_INIT,
    ST_FORWARD_STEP,
    ST_FORWARD_UPDATE,
    ST_BACK_INIT,
    ST_BACK_STEP,
    ST_BACK_UPDATE,
    ST_TRACK_LOAD,
    ST_TRACK_UPDATE,
    ST_TRACK_WAIT,
    ST_NORM,
    ST_NORM_TERM,
    ST_NORM_WAIT,
    ST_NORM_CHECK,
    ST_OUT_READ,
    ST_OUT_WRITE,
    ST_DONE,
    ST_FAIL
  } solver_state_e;

  // next state of the schedule and what it issues this clock
  typedef struct packed {
    solver_state_e state;
    logic [COEFF_W-1:0] step;
    logic [SOLVER_POSITION_W-1:0] position;
    logic [SOLVER_POSITION_W-1:0] term;
    logic [SOLVER_GAP_W-1:0] gap;
    solver_slot_t slot;
    logic read_request;
    logic [GRAM_ADDR_W-1:0] read_addr;
    logic diagonal_write;
    logic compare_valid;
    fp32_t compare_value;
    fp32_t compare_limit;
    logic fail;
    err_e fail_code;
  } solver_plan_t;

  // column offsets of the packed triangle, a constant table
  typedef logic [COEFFS-1:0][GRAM_ADDR_W-1:0] column_table_t;

  function automatic column_table_t column_offsets();
    column_table_t table_value;
    for (int column = 0; column < COEFFS; column++) begin
      table_value[column] = GRAM_ADDR_W'(column * (column + 1) / 2);
    end
    return table_value;
  endfunction

  localparam column_table_t COLUMN_OFFSET = column_offsets();

  function automatic logic [GRAM_ADDR_W-1:0] gram_element(logic [COEFF_W-1:0] row,
                                                          logic [COEFF_W-1:0] column);
    return GRAM_ADDR_W'(row) + COLUMN_OFFSET[column];
  endfunction

  function automatic cfp32_t real_value(fp32_t value);
    return '{re: value, im: FP_ZERO};
  endfunction

endpackage
