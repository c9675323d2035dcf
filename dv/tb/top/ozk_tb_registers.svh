typedef enum int {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_W1C,
  ACCESS_WO,
  ACCESS_WC
} access_e;

typedef enum int {
  SCOPE_GLOBAL,
  SCOPE_CHAIN
} scope_e;

// one field of the register description
typedef struct {
  scope_e scope;
  logic [15:0] offset;
  string register_name;
  string name;
  int msb;
  int lsb;
  access_e access;
  logic [31:0] reset;
} field_t;

// one register word as seen from the bus, with one mask per access type
typedef struct {
  string name;
  string register_name;
  logic [15:0] addr;
  int chain;
  access_e access;
  logic [31:0] read_mask;
  logic [31:0] reset;
  logic [31:0] rw_mask;
  logic [31:0] ro_mask;
  logic [31:0] w1c_mask;
  logic [31:0] wo_mask;
  logic [31:0] wc_mask;
} register_t;

field_t fields[$];
register_t registers[$];

localparam logic [31:0] BUILD_VALUE = 32'(BUILD) | 32'(CHAINS) << 4
      | 32'(BUILD == BUILD_MACRO ? MACRO_BRANCHES : SMALL_BRANCHES) << 8 | 32'(ORX_WIDTH) << 16;
localparam int BRANCH_COUNT = BUILD == BUILD_MACRO ? MACRO_BRANCHES : SMALL_BRANCHES;
localparam int COEFF_MAP_WORDS = COEFFS / 4;

function automatic void add_field(scope_e scope, logic [15:0] offset, string register_name,
                                  string name, int msb, int lsb, access_e access,
                                  logic [31:0] reset);
  field_t entry;
  entry.scope = scope;
  entry.offset = offset;
  entry.register_name = register_name;
  entry.name = name;
  entry.msb = msb;
  entry.lsb = lsb;
  entry.access = access;
  entry.reset = reset;
  fields.push_back(entry);
endfunction

`include "ozk_tb_regs_table.svh"

function automatic logic [31:0] field_mask(int msb, int lsb);
  return 32'((64'd1 << (msb + 1)) - (64'd1 << lsb));
endfunction

// adds the fields of one register to a word, at a byte shift for the
// coefficient map entries
function automatic void fill_word(ref register_t word, input string register_name, input int shift);
  logic [31:0] mask;
  foreach (fields[f]) begin
    if (fields[f].register_name != register_name) continue;
    mask = field_mask(fields[f].msb, fields[f].lsb) << shift;
    word.reset |= (fields[f].reset << (fields[f].lsb + shift)) & mask;
    case (fields[f].access)
      ACCESS_RW:  word.rw_mask |= mask;
      ACCESS_RO:  word.ro_mask |= mask;
      ACCESS_W1C: word.w1c_mask |= mask;
      ACCESS_WO:  word.wo_mask |= mask;
      ACCESS_WC:  word.wc_mask |= mask;
      default:    ;
    endcase
  end
  word.read_mask = word.rw_mask | word.ro_mask | word.w1c_mask | word.wc_mask;
  if (word.ro_mask == word.read_mask && word.wo_mask == 0) word.access = ACCESS_RO;
  else if (word.wc_mask != 0) word.access = ACCESS_WC;
  else if (word.w1c_mask != 0) word.access = ACCESS_W1C;
  else if (word.rw_mask == 0) word.access = ACCESS_WO;
  else word.access = ACCESS_RW;
endfunction

function automatic void add_word(string name, string register_name, logic [15:0] addr, int chain,
                                 int entries);
  register_t word;
  word.name = name;
  word.register_name = register_name;
  word.addr = addr;
  word.chain = chain;
  word.reset = 0;
  word.rw_mask = 0;
  word.ro_mask = 0;
  word.w1c_mask = 0;
  word.wo_mask = 0;
  word.wc_mask = 0;
  for (int entry = 0; entry < entries; entry++) fill_word(word, register_name, 8 * entry);

  // bits of absent chains read zero
  if (register_name == "AUTO_CTRL") begin
    word.rw_mask &= ~(32'hF00 & ~(32'((1 << CHAINS) - 1) << 8));
    word.read_mask = word.rw_mask | word.ro_mask;
  end
  registers.push_back(word);
endfunction

// Every register word of the build. The branch and coefficient map arrays
// are laid out as the register header defines them, because the field
// tables give only their first word.
function automatic void build_register_table();
  bit seen[string];
  fields.delete();
  registers.delete();
  add_documented_fields();
  foreach (fields[f]) begin
    string register_name;
    register_name = fields[f].register_name;
    if (seen.exists(register_name)) continue;
    seen[register_name] = 1'b1;
    if (fields[f].scope == SCOPE_GLOBAL) begin
      add_word(register_name, register_name, fields[f].offset, 0, 1);
      continue;
    end
    for (int c = 0; c < CHAINS; c++) begin
      if (register_name == "CH_BRANCH_CFG") begin
        for (int k = 0; k < BRANCH_COUNT; k++) begin
          add_word($sformatf("CH%0d_BRANCH_CFG%0d", c, k), register_name, chain_reg(
                   c, fields[f].offset[7:0] + 8'(4 * k)), c, 1);
        end
      end else if (register_name == "CH_COEFF_MAP") begin
        for (int w = 0; w < COEFF_MAP_WORDS; w++) begin
          add_word($sformatf("CH%0d_COEFF_MAP%0d", c, w), register_name, chain_reg(
                   c, fields[f].offset[7:0] + 8'(4 * w)), c, 4);
        end
      end else begin
        add_word($sformatf("CH%0d_%s", c, register_name.substr(3, register_name.len() - 1)),
                 register_name, chain_reg(c, fields[f].offset[7:0]), c, 1);
      end
    end
  end
endfunction

function automatic int find_register(logic [15:0] addr);
  foreach (registers[r]) if (registers[r].addr == {addr[15:2], 2'b00}) return r;
  return -1;
endfunction

// Refusal of a write at idle with no bank committed, from the field ranges of
// the register notes: the code, or ERR_NONE when the write is accepted.
function automatic err_e write_outcome(register_t word, logic [31:0] value, logic [3:0] strobe);
  if (word.access == ACCESS_RO) return ERR_REFUSED_WRITE;
  case (word.register_name)
    "ILC_CTRL": begin
      if (value[3:0] == 0 || value[10:8] > 6 || value[15:12] < 10 || value[15:12] > 13)
        return ERR_REFUSED_WRITE;
    end
    "CAP_CTRL": if (32'(value[1:0]) >= CHAINS) return ERR_REFUSED_WRITE;
    "CAP_WINDOW_PAGE": if (value[2:0] > 4) return ERR_REFUSED_WRITE;
    "CAP_SEARCH_WINDOW": begin
      if (value[24:16] == 0 || value[24:16] > 256) return ERR_REFUSED_WRITE;
    end
    "CH_BRANCH_CFG": if (5'(value[3:0]) + 5'(value[11:8]) > 15) return ERR_REFUSED_WRITE;
    "CH_COEFF_MAP": begin
      for (int entry = 0; entry < 4; entry++) begin
        if (value[8*entry+7] && 32'(value[8*entry+:4]) >= BRANCH_COUNT) return ERR_REFUSED_WRITE;
      end
    end
    "CH_CTRL": if (strobe[0] && value[0]) return ERR_NO_COMMITTED;
    default: ;
  endcase
  return ERR_NONE;
endfunction

// register space words outside the table, then sample addresses of the window gaps
function automatic void unmapped_addresses(ref logic [15:0] addresses[$]);
  addresses.delete();
  for (int addr = 0; addr < 'h1000; addr += 4) begin
    if (find_register(16'(addr)) < 0) addresses.push_back(16'(addr));
  end
  for (int addr = 'h1000 + CHAINS * 'h200; addr < 'h4000; addr += 'h100) begin
    // the slope window of the Small-cell build is mapped
    if (BUILD == BUILD_SMALL && addr >= int'(WIN_SLOPE_BASE)
        && addr < int'(WIN_SLOPE_BASE) + int'(WIN_SLOPE_SIZE)) continue;
    addresses.push_back(16'(addr));
    addresses.push_back(16'(addr + 'hFC));
  end
  for (int c = 0; c < MAX_CHAINS; c++) begin
    for (int branch = c < CHAINS ? BRANCH_COUNT : 0; branch < 16; branch++) begin
      addresses.push_back(WIN_LUT_BASE + 16'(c * 'h1000 + branch * 'h100));
      addresses.push_back(WIN_LUT_BASE + 16'(c * 'h1000 + branch * 'h100 + 'hFC));
    end
  end
endfunction

// every readable register at its reset value, without wait states
task automatic check_reset_values(output int checked);
  logic [31:0] data;
  checked = 0;
  foreach (registers[r]) begin
    u_apb.read(registers[r].addr, data);
    checked++;
    if (u_apb.last_waits != 0) begin
      fail($sformatf("%s: %0d wait states", registers[r].name, u_apb.last_waits));
    end
    if (data !== (registers[r].reset & registers[r].read_mask)) begin
      fail($sformatf(
           "%s reads 0x%08h after reset, expected 0x%08h",
           registers[r].name,
           data,
           registers[r].reset & registers[r].read_mask
           ));
    end
  end
endtask

typedef struct packed {
  logic [4:0] code;
  logic [1:0] chain;
  logic [3:0] phase;
} log_entry_t;

log_entry_t expected_log[$];

function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                      logic [3:0] strobe);
  logic [31:0] result;
  for (int b = 0; b < 4; b++) begin
    result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
  end
  return result;
endfunction

task automatic expect_read(string name, logic [15:0] addr, logic [31:0] expected,
                           logic [31:0] mask = 32'hFFFF_FFFF);
  logic [31:0] data;
  u_apb.read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    fail($sformatf(
         "%s at 0x%04h reads 0x%08h, expected 0x%08h", name, addr, data & mask, expected & mask));
  end
endtask

// a refused write, which the log must show; it completes without wait states
task automatic refused_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe, err_e code,
                             int chain, phase_e phase = PHASE_IDLE);
  u_apb.write(addr, data, strobe, 1'b1);
  if (u_apb.last_waits != 0) begin
    fail($sformatf("refused write 0x%04h took %0d wait states", addr, u_apb.last_waits));
  end
  expected_log.push_back('{code: code, chain: 2'(chain), phase: phase});
endtask

// drains the log and compares it with the refusals made so far
task automatic check_log(bit overflow);
  logic [31:0] data;
  int count;
  u_apb.read(REG_LOG_STATUS, data);
  count = expected_log.size() > 16 ? 16 : expected_log.size();
  if (data[4:0] != 5'(count) || data[8] != overflow) begin
    fail($sformatf("LOG_STATUS 0x%08h, expected count %0d overflow %0d", data, count, overflow));
  end
  for (int n = 0; n < count; n++) begin
    u_apb.read(REG_LOG_DATA, data);
    if (data[31] != 1'b1 || data[4:0] != expected_log[n].code || data[9:8] != expected_log[n].chain
          || data[15:12] != expected_log[n].phase || (data & 32'h7FFF_0CE0) != 0) begin
      fail($sformatf(
           "log entry %0d reads 0x%08h, expected code %0d chain %0d phase %0d valid",
           n,
           data,
           expected_log[n].code,
           expected_log[n].chain,
           expected_log[n].phase
           ));
    end
  end
  u_apb.read(REG_LOG_DATA, data);
  if (data != 0) fail($sformatf("LOG_DATA of an empty log reads 0x%08h", data));
  expected_log.delete();
endtask
