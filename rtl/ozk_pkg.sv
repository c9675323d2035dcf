package ozk_pkg;

  // builds
  typedef enum logic [3:0] {
    BUILD_MACRO = 4'd0,
    BUILD_SMALL = 4'd1
  } build_e;

  localparam int MACRO_CHAINS = 4;
  localparam int MACRO_BRANCHES = 12;
  localparam int MACRO_ORX_WIDTH = 14;
  localparam int SMALL_CHAINS = 2;
  localparam int SMALL_BRANCHES = 1;
  localparam int SMALL_ORX_WIDTH = 10;

  localparam int MAX_CHAINS = 4;
  localparam int MAX_BRANCHES = 12;
  localparam int CHAIN_W = 2;
  localparam int BRANCH_W = 4;

  // samples, Q1.15, lane 0 is the earlier sample of a pair
  localparam int SAMPLE_W = 16;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef struct packed {
    sample_t i;
    sample_t q;
  } iq_t;
  typedef iq_t [1:0] pair_t;

  // observation samples, always held at 14 bits; a 10-bit port is left-aligned
  localparam int ORX_W = 14;
  typedef logic signed [ORX_W-1:0] orx_sample_t;
  typedef struct packed {
    orx_sample_t i;
    orx_sample_t q;
  } orx_iq_t;
  typedef orx_iq_t [1:0] orx_pair_t;

  // adaptation samples in capture memory and passes, Q2.16
  localparam int ADAPT_W = 18;
  typedef logic signed [ADAPT_W-1:0] adapt_sample_t;
  typedef struct packed {
    adapt_sample_t i;
    adapt_sample_t q;
  } adapt_iq_t;
  typedef adapt_iq_t [1:0] adapt_pair_t;

  // averaged observation, sum of up to 64 ORx samples
  localparam int ACC_W = 20;
  typedef logic signed [ACC_W-1:0] acc_sample_t;
  typedef struct packed {
    acc_sample_t i;
    acc_sample_t q;
  } acc_iq_t;

  // magnitude, same LSB as a sample
  localparam int MAG_W = 16;
  typedef logic [MAG_W-1:0] mag_t;

  // branch LUTs, complex gain in Q3.13
  localparam int LUT_NODES = 64;
  localparam int NODE_W = 6;
  localparam int LUT_W = 16;
  localparam int LUT_FRAC_W = 9;
  localparam int LUT_FRAC_BITS = 13;
  typedef logic signed [LUT_W-1:0] lut_value_t;
  typedef struct packed {
    lut_value_t i;
    lut_value_t q;
  } lut_entry_t;

  // branch delay and lag, delay + lag <= MAX_TAP
  localparam int TAP_W = 4;
  localparam int MAX_TAP = 15;
  typedef struct packed {
    logic [TAP_W-1:0] lag;
    logic [TAP_W-1:0] delay;
  } branch_cfg_t;

  // GMP coefficients: coefficient j feeds branch BRANCH at power |x|^(2*POWER)
  localparam int COEFFS = 32;
  localparam int COEFF_W = 5;
  localparam int POWER_W = 3;
  typedef struct packed {
    logic enable;
    logic [POWER_W-1:0] power;
    logic [BRANCH_W-1:0] branch;
  } coeff_map_t;

  // per-pair datapath selection
  typedef enum logic [1:0] {
    SEL_BYPASS = 2'd0,
    SEL_BANK0  = 2'd1,
    SEL_BANK1  = 2'd2
  } sel_e;

  // forward path, input port to output port in clocks
  localparam int CORDIC_ITERATIONS = 13;
  localparam int CORDIC_GUARD = 3;
  localparam int CORDIC_GAIN_INV = 39797;
  localparam int ACT_LATENCY = 28;
  localparam int ACT_LATENCY_LIMIT = 32;

  // actuator leaves shared with other units
  localparam int CORDIC_LATENCY = 8;
  localparam int LIMITER_LATENCY = 8;
  localparam int TAP_SAMPLES = MAX_TAP + 2;
  localparam int PRODUCT_W = 2 * SAMPLE_W + 1;

  // shadow LUT write, one entry per clock into the named bank
  typedef struct packed {
    logic valid;
    logic bank;
    logic [BRANCH_W-1:0] branch;
    logic [NODE_W-1:0] node;
    lut_entry_t data;
  } lut_write_t;

  // playback into the actuator input, shared by all chains
  typedef struct packed {
    logic  valid;
    logic  first;
    pair_t pair;
  } play_stream_t;

  // chain input tap towards the capture controller
  typedef struct packed {
    logic  valid;
    logic  slot;
    pair_t pair;
  } tap_stream_t;

  // observation input after the port
  typedef struct packed {
    logic valid;
    logic [1:0] over;
    orx_pair_t pair;
  } orx_stream_t;

  // capture memory: 8 samples a word, four clock slots per word
  localparam int CAP_MAX_N = 8192;
  localparam int CAP_WORD_SAMPLES = 8;
  localparam int CAP_WORDS = CAP_MAX_N / CAP_WORD_SAMPLES;
  localparam int CAP_ADDR_W = 10;
  localparam int CAP_INDEX_W = 13;
  localparam int CAP_SLOTS = 4;
  localparam int CAP_BACKGROUND_SLOT = 3;
  localparam int REF_WORD_W = CAP_WORD_SAMPLES * 2 * SAMPLE_W;
  localparam int PLAY_WORD_W = CAP_WORD_SAMPLES * 2 * ADAPT_W;
  localparam int OBS_WORD_W = CAP_WORD_SAMPLES * 2 * ACC_W;
  localparam int CAP_GAP_WORDS = 4;
  localparam int MAX_LOG2_L = 6;
  localparam int MIN_LOG2_N = 10;
  localparam int MAX_LOG2_N = 13;

  typedef enum logic [2:0] {
    CAP_MEM_REF   = 3'd0,
    CAP_MEM_PLAY0 = 3'd1,
    CAP_MEM_PLAY1 = 3'd2,
    CAP_MEM_OBS0  = 3'd3,
    CAP_MEM_OBS1  = 3'd4
  } cap_mem_e;

  typedef enum logic [1:0] {
    CAP_MODE_REFERENCE = 2'd0,
    CAP_MODE_AVERAGED  = 2'd1,
    CAP_MODE_LIVE      = 2'd2
  } cap_mode_e;


  // capture memory client port; a client holds its request until granted,
  // and read data returns CAP_RD_LATENCY clocks after the grant
  localparam int CAP_RD_LATENCY = 2;
  typedef struct packed {
    logic req;
    logic we;
    cap_mem_e mem;
    logic [CAP_ADDR_W-1:0] addr;
    logic [OBS_WORD_W-1:0] wdata;
  } cap_req_t;
  typedef struct packed {
    logic gnt;
    logic rvalid;
    logic [OBS_WORD_W-1:0] rdata;
  } cap_rsp_t;

  typedef enum logic [3:0] {
    CLIENT_PLAYBACK   = 4'd0,
    CLIENT_CAPTURE_RD = 4'd1,
    CLIENT_CAPTURE_WR = 4'd2,
    CLIENT_COND_REF   = 4'd3,
    CLIENT_COND_PLAY  = 4'd4,
    CLIENT_COND_OBS   = 4'd5,
    CLIENT_PASS_WR    = 4'd6,
    CLIENT_APB        = 4'd7,
    CLIENT_CORR       = 4'd8
  } cap_client_e;
  localparam int CAP_CLIENTS = 9;

  // conditioned read stream, observation to ILC engine, one pair a clock
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [1:0] use_sample;
    logic [CAP_INDEX_W-1:0] index;
    adapt_pair_t ref_pair;
    adapt_pair_t play_pair;
    adapt_pair_t obs_pair;
  } cond_stream_t;

  // unit configuration, latched by each unit at its start
  localparam int STEP_W = 16;
  typedef struct packed {
    logic [3:0] iterations;
    logic gain_law;
    logic auto_step;
    logic [2:0] log2_l;
    logic [3:0] log2_n;
    logic [STEP_W-1:0] beta;
    logic [STEP_W-1:0] rho;
    logic [STEP_W-1:0] init_gain;
    logic [MAG_W-1:0] amp_threshold;
    logic [MAG_W-1:0] pa_max;
    logic [MAG_W-1:0] track_threshold;
  } ilc_cfg_t;

  // ILC engine passes and reported norms
  typedef enum logic [1:0] {
    PASS_INIT   = 2'd0,
    PASS_UPDATE = 2'd1,
    PASS_NMSE   = 2'd2,
    PASS_TRACK  = 2'd3
  } ilc_pass_e;
  localparam int ILC_ITER_W = 4;
  localparam int ILC_HALVING_W = 2;
  localparam int NORM_W = 46;
  localparam int NORM_FRAC_BITS = 30;

  localparam int ALIGN_DELAY_W = 10;
  localparam int ALIGN_FRAC_W = 16;
  localparam int ALIGN_GAIN_W = 24;
  typedef struct packed {
    logic known;
    logic [ALIGN_DELAY_W-1:0] delay;
    logic [ALIGN_FRAC_W-1:0] frac;
    logic signed [ALIGN_GAIN_W-1:0] gain_i;
    logic signed [ALIGN_GAIN_W-1:0] gain_q;
    logic [STEP_W-1:0] step;
  } align_t;

  // normalized loop gain extremes of the first capture, unsigned Q4.12
  localparam int LOOP_GAIN_W = 16;
  localparam int LOOP_GAIN_FRAC_BITS = 12;
  typedef logic [LOOP_GAIN_W-1:0] loop_gain_t;

  // verified peak power max(I^2 + Q^2) of the chain input, exact
  localparam int PEAK_POWER_W = 2 * SAMPLE_W;
  typedef logic [PEAK_POWER_W-1:0] peak_power_t;

  typedef struct packed {
    logic [15:0] settle;
    logic [31:0] watchdog;
    logic [7:0]  reject_limit;
    logic [31:0] blank_threshold;
    logic [15:0] slip_coherence;
  } cap_cfg_t;

  typedef logic [31:0] fp32_t;
  typedef struct packed {
    fp32_t loading;
    fp32_t cond_limit;
    fp32_t norm_limit;
    fp32_t mu;
  } solver_cfg_t;

  // solver Gram store, complex FP32 words in packed upper-triangle order
  typedef struct packed {
    fp32_t re;
    fp32_t im;
  } cfp32_t;
  localparam int GRAM_TRIANGLE = COEFFS * (COEFFS + 1) / 2;
  localparam int GRAM_DEPTH = GRAM_TRIANGLE + COEFFS;
  localparam int GRAM_ADDR_W = 10;
  localparam int COL_SHIFT_W = 8;
  typedef logic signed [COL_SHIFT_W-1:0] col_shift_t;

  // correlator: 10 tile passes of H^H H, then the H^H r pass
  localparam int CORR_GRAM_PASSES = 10;
  localparam int CORR_PASSES = CORR_GRAM_PASSES + 1;
  localparam int CORR_PASS_W = 4;
  localparam int CORR_SAT_COUNT_W = 16;
  typedef enum logic {
    SOLVE_IDENTIFY = 1'b0,
    SOLVE_TRACK    = 1'b1
  } solve_mode_e;

  // bank manager
  typedef enum logic [1:0] {
    BANK_EMPTY     = 2'd0,
    BANK_LOADED    = 2'd1,
    BANK_COMMITTED = 2'd2
  } bank_state_e;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_APB  = 2'd1,
    OWNER_JOB  = 2'd2
  } owner_e;

  typedef enum logic [1:0] {
    TRIAL_IDLE    = 2'd0,
    TRIAL_ARMED   = 2'd1,
    TRIAL_RUNNING = 2'd2,
    TRIAL_ROLLING = 2'd3
  } trial_e;

  // bank manager requests, answered one clock later
  typedef enum logic [3:0] {
    BANK_OP_NONE     = 4'd0,
    BANK_OP_CLAIM    = 4'd1,
    BANK_OP_ADOPT    = 4'd2,
    BANK_OP_BUILT    = 4'd3,
    BANK_OP_TRIAL    = 4'd4,
    BANK_OP_COMMIT   = 4'd5,
    BANK_OP_ROLLBACK = 4'd6,
    BANK_OP_ABORT    = 4'd7,
    BANK_OP_RELEASE  = 4'd8,
    BANK_OP_STOP     = 4'd9
  } bank_op_e;

  // jobs
  typedef enum logic [2:0] {
    JOB_NONE        = 3'd0,
    JOB_REF_CAPTURE = 3'd1,
    JOB_IDENTIFY    = 3'd2,
    JOB_TRACK       = 3'd3,
    JOB_MONITOR     = 3'd4,
    JOB_VERIFY      = 3'd5,
    JOB_ABORT       = 3'd7
  } job_e;

  // job phases, reported in status and in the error log
  typedef enum logic [3:0] {
    PHASE_IDLE     = 4'd0,
    PHASE_REF      = 4'd1,
    PHASE_SETTLE   = 4'd2,
    PHASE_INIT     = 4'd3,
    PHASE_CAPTURE  = 4'd4,
    PHASE_ALIGN    = 4'd5,
    PHASE_UPDATE   = 4'd6,
    PHASE_FIT      = 4'd7,
    PHASE_SOLVE    = 4'd8,
    PHASE_LUT      = 4'd9,
    PHASE_BASELINE = 4'd10,
    PHASE_TRIAL    = 4'd11,
    PHASE_VERIFY   = 4'd12,
    PHASE_DECIDE   = 4'd13,
    PHASE_RESTORE  = 4'd14
  } phase_e;

  // error log codes
  typedef enum logic [4:0] {
    ERR_NONE           = 5'd0,
    ERR_BUSY           = 5'd1,
    ERR_REFUSED_WRITE  = 5'd2,
    ERR_OWNED_STORE    = 5'd3,
    ERR_NO_COMMITTED   = 5'd4,
    ERR_CAP_REJECTS    = 5'd5,
    ERR_CAP_WATCHDOG   = 5'd6,
    ERR_OUT_OF_WINDOW  = 5'd7,
    ERR_DIVERGED       = 5'd8,
    ERR_PIVOT          = 5'd9,
    ERR_CONDITION      = 5'd10,
    ERR_NORM           = 5'd11,
    ERR_NOT_BETTER     = 5'd12,
    ERR_ABORTED        = 5'd13,
    ERR_STROBE_TIMEOUT = 5'd14,
    ERR_LUT_SATURATED  = 5'd15,
    ERR_NO_REF         = 5'd16,
    ERR_NO_ALIGNMENT   = 5'd17,
    ERR_LOW_DRIVE      = 5'd18
  } err_e;

  // per-chain bank manager status
  typedef struct packed {
    sel_e live;
    bank_state_e [1:0] state;
    owner_e [1:0] owner;
    trial_e trial;
    logic [1:0] theta_valid;
    logic shadow;
    logic shadow_open;
    logic change_armed;
    logic hold_valid;
    logic hold_enable;
    logic dpd_enabled;
    logic config_open;
    logic enable_refused;
    err_e store_err;
  } bank_status_t;

  // sequencer and register block
  typedef struct packed {
    logic valid;
    err_e code;
    logic [CHAIN_W-1:0] chain;
    phase_e phase;
  } log_entry_t;

  typedef struct packed {
    logic valid;
    job_e job;
    logic [CHAIN_W-1:0] chain;
    logic use_ref;
    logic slot_start;
  } job_cmd_t;

  typedef struct packed {
    logic busy;
    job_e job;
    logic [CHAIN_W-1:0] chain;
    phase_e phase;
    err_e result;
    logic [3:0] iteration;
    logic [31:0] clocks;
  } job_status_t;

  typedef struct packed {
    logic valid;
    logic [CHAIN_W-1:0] chain;
    logic candidate;
    fp32_t error_norm;
    fp32_t reference_norm;
  } nmse_update_t;

  typedef struct packed {
    logic valid;
    logic [CHAIN_W-1:0] chain;
    align_t value;
  } align_update_t;

  typedef struct packed {
    logic valid;
    logic [CHAIN_W-1:0] chain;
  } orx_steer_t;

  // repetition reject reasons
  typedef enum logic [1:0] {
    REJECT_OVERRANGE = 2'd0,
    REJECT_GAP       = 2'd1,
    REJECT_BLANKING  = 2'd2,
    REJECT_SLIP      = 2'd3
  } reject_e;
  localparam int REJECT_REASONS = 4;
  localparam int REJECT_COUNT_W = 8;

  // clocks from the last pair of a repetition to its accept or reject decision
  localparam int CAP_DECIDE_DELAY = 12;

  // slip check lags D - 1, D and D + 1, and the |c|^2 pattern they are matched to
  localparam int SLIP_LAGS = 3;
  localparam int SLIP_PATTERN_W = 16;

  // delay search window in integer lags, one guard lag is added at each end
  localparam int SEARCH_LAGS_W = 9;
  localparam int SEARCH_MAX_LAGS = 256;
  typedef struct packed {
    logic [ALIGN_DELAY_W-1:0] start;
    logic [SEARCH_LAGS_W-1:0] lags;
  } search_window_t;

  // bin fitter node sums, weights in 1/512 and 8,192 samples
  localparam int BIN_ACC_W = 58;
  typedef struct packed {
    logic signed [BIN_ACC_W-1:0] re;
    logic signed [BIN_ACC_W-1:0] im;
    logic signed [BIN_ACC_W-1:0] power;
  } bin_acc_t;
  localparam int BIN_SLOPE_W = 16;

  // interrupt status bits
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ERROR = 1;
  localparam int IRQ_NMSE_ALARM = 2;
  localparam int IRQ_LOG_OVERFLOW = 3;
  localparam int IRQ_BITS = 4;

  // register map, byte addresses
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_JOB_CMD = 16'h0020;
  localparam logic [15:0] REG_JOB_STATUS = 16'h0024;
  localparam logic [15:0] REG_JOB_CLOCKS = 16'h0028;
  localparam logic [15:0] REG_ILC_CTRL = 16'h0030;
  localparam logic [15:0] REG_ILC_STEP = 16'h0034;
  localparam logic [15:0] REG_ILC_RHO = 16'h0038;
  localparam logic [15:0] REG_ILC_INIT_GAIN = 16'h003C;
  localparam logic [15:0] REG_ILC_AMP_THRESHOLD = 16'h0040;
  localparam logic [15:0] REG_ILC_PA_MAX = 16'h0044;
  localparam logic [15:0] REG_TRACK_AMP_THRESHOLD = 16'h004C;
  localparam logic [15:0] REG_CAP_CTRL = 16'h0050;
  localparam logic [15:0] REG_CAP_SETTLE = 16'h0054;
  localparam logic [15:0] REG_CAP_WATCHDOG = 16'h0058;
  localparam logic [15:0] REG_CAP_REJECT_LIMIT = 16'h005C;
  localparam logic [15:0] REG_CAP_BLANK_THRESHOLD = 16'h0060;
  localparam logic [15:0] REG_CAP_SLIP_COHERENCE = 16'h0064;
  localparam logic [15:0] REG_CAP_WINDOW_PAGE = 16'h0068;
  localparam logic [15:0] REG_CAP_SEARCH_WINDOW = 16'h006C;
  localparam logic [15:0] REG_SOLVER_LOADING = 16'h0070;
  localparam logic [15:0] REG_SOLVER_COND_LIMIT = 16'h0074;
  localparam logic [15:0] REG_SOLVER_NORM_LIMIT = 16'h0078;
  localparam logic [15:0] REG_TRACK_MU = 16'h007C;
  localparam logic [15:0] REG_MARGIN = 16'h0080;
  localparam logic [15:0] REG_STROBE_TIMEOUT = 16'h0084;
  localparam logic [15:0] REG_TIMER_INTERVAL = 16'h0088;
  localparam logic [15:0] REG_AUTO_CTRL = 16'h008C;
  localparam logic [15:0] REG_NMSE_ALARM = 16'h0090;
  localparam logic [15:0] REG_PEAK_TOLERANCE = 16'h0094;
  localparam logic [15:0] REG_CAP_REJECTS = 16'h0098;
  localparam logic [15:0] REG_CORR_SAT_COUNT = 16'h009C;
  localparam logic [15:0] REG_LOG_STATUS = 16'h00A0;
  localparam logic [15:0] REG_LOG_DATA = 16'h00A4;

  localparam logic [15:0] REG_CHAIN_BASE = 16'h0100;
  localparam logic [15:0] REG_CHAIN_STRIDE = 16'h0100;
  localparam logic [7:0] CH_CTRL = 8'h00;
  localparam logic [7:0] CH_STATUS = 8'h04;
  localparam logic [7:0] CH_PEAK_LIMIT = 8'h08;
  localparam logic [7:0] CH_GUARD_COUNT = 8'h0C;
  localparam logic [7:0] CH_TIMEOUT_COUNT = 8'h10;
  localparam logic [7:0] CH_LUT_SAT_COUNT = 8'h14;
  localparam logic [7:0] CH_ALIGN_DELAY = 8'h20;
  localparam logic [7:0] CH_ALIGN_FRAC = 8'h24;
  localparam logic [7:0] CH_ALIGN_GAIN_I = 8'h28;
  localparam logic [7:0] CH_ALIGN_GAIN_Q = 8'h2C;
  localparam logic [7:0] CH_ALIGN_STEP = 8'h30;
  localparam logic [7:0] CH_LOOP_GAIN = 8'h34;
  localparam logic [7:0] CH_NMSE_LIVE_ERR = 8'h40;
  localparam logic [7:0] CH_NMSE_LIVE_REF = 8'h44;
  localparam logic [7:0] CH_NMSE_CAND_ERR = 8'h48;
  localparam logic [7:0] CH_NMSE_CAND_REF = 8'h4C;
  localparam logic [7:0] CH_NOISE_ENERGY = 8'h50;
  localparam logic [7:0] CH_PEAK_BANK0 = 8'h54;
  localparam logic [7:0] CH_PEAK_BANK1 = 8'h58;
  localparam logic [7:0] CH_BRANCH_CFG = 8'h80;
  localparam logic [7:0] CH_COEFF_MAP = 8'hC0;

  localparam logic [15:0] WIN_THETA_BASE = 16'h1000;
  localparam logic [15:0] WIN_THETA_SIZE = 16'h0800;
  localparam logic [15:0] WIN_SLOPE_BASE = 16'h2000;
  localparam logic [15:0] WIN_SLOPE_SIZE = 16'h0800;
  localparam logic [15:0] WIN_LUT_BASE = 16'h4000;
  localparam logic [15:0] WIN_LUT_SIZE = 16'h4000;
  localparam logic [15:0] WIN_CAP_BASE = 16'h8000;
  localparam logic [15:0] WIN_CAP_SIZE = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h4F5A_4450;

  // capture-and-score steps of a job
  typedef enum logic [1:0] {
    STEP_REF      = 2'd0,
    STEP_BASELINE = 2'd1,
    STEP_LIVE     = 2'd2
  } seq_step_e;

  // answer of a capture or a pass to the sequencer step that started it
  typedef struct packed {
    logic busy;
    logic done;
    logic fail;
    err_e err;
  } seq_answer_t;

  // trial leaf of the sequencer, live segments of each set in TRACK
  localparam int TRIAL_SEGMENTS = 8;
  localparam int TRIAL_SEG_W = 3;

  typedef enum logic [4:0] {
    TR_IDLE        = 5'd0,
    TR_NEXT        = 5'd1,
    TR_ARM         = 5'd2,
    TR_ARM_WAIT    = 5'd3,
    TR_RUN         = 5'd4,
    TR_BACK        = 5'd5,
    TR_BACK_WAIT   = 5'd6,
    TR_BACK_RUN    = 5'd7,
    TR_CAP         = 5'd8,
    TR_CAP_RUN     = 5'd9,
    TR_NMSE        = 5'd10,
    TR_NMSE_RUN    = 5'd11,
    TR_POOL        = 5'd12,
    TR_POOL_RUN    = 5'd13,
    TR_NOISE       = 5'd14,
    TR_NOISE_ADD   = 5'd15,
    TR_NOISE_MUL   = 5'd16,
    TR_CORRECT     = 5'd17,
    TR_CORRECT_RUN = 5'd18,
    TR_REPORT_LIVE = 5'd19,
    TR_REPORT_CAND = 5'd20,
    TR_DECIDE      = 5'd21,
    TR_DECIDE_RUN  = 5'd22,
    TR_COMMIT      = 5'd23,
    TR_COMMIT_RUN  = 5'd24
  } trial_state_e;

  // orders of the job sequence to its step leaves
  typedef struct packed {
    logic ilc_start;
    logic ilc_stop;
    logic score_start;
    seq_step_e score_step;
    logic score_stop;
    logic trial_start;
    logic trial_stop;
  } seq_order_t;

  // state of a step leaf as the job sequence sees it
  typedef struct packed {
    logic   busy;
    logic   done;
    logic   fail;
    err_e   err;
    phase_e phase;
  } seq_leaf_t;

endpackage
