package ozk_tb_pkg;

  import ozk_pkg::*;
  import ozk_plant_pkg::*;

  typedef enum int {
    SOURCE_IDLE,
    SOURCE_RANDOM,
    SOURCE_FILE,
    SOURCE_QUEUE
  } source_e;

  // a pair as present on a port in one cycle
  typedef struct packed {
    longint unsigned cycle;
    logic valid;
    logic slot;
    pair_t pair;
  } record_t;

  // CFR stream of one chain: a pair on every clock, valid or not, with a slot
  // strobe on every slot_pairs-th valid pair
  class ozk_tb_cfr_driver;
    int chain;
    virtual ozk_tb_chain_if vif;
    source_e source;
    int valid_percent;
    int slot_pairs;
    int amplitude;
    bit junk_on_invalid;
    bit logging;
    ozk_random random;
    pair_t samples[$];
    pair_t directed[$];
    int position;
    int slot_count;
    record_t log[$];

    function new(int chain_index, virtual ozk_tb_chain_if chain_if);
      chain = chain_index;
      vif = chain_if;
      source = SOURCE_IDLE;
      valid_percent = 100;
      slot_pairs = 64;
      amplitude = 32767;
      junk_on_invalid = 1'b1;
      logging = 1'b0;
      random = new(64'hC0FF_EE00 + 64'(chain_index));
      position = 0;
      slot_count = 0;
    endfunction

    function void reseed(longint unsigned seed);
      random = new(seed);
    endfunction

    function void load(string path);
      int fd;
      logic [63:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "chain %0d cannot open %s", chain, path);
      samples.delete();
      while ($fscanf(fd, "%h", word) == 1) samples.push_back(pair_t'(word));
      $fclose(fd);
      if (samples.size() == 0) $fatal(1, "chain %0d read no pairs from %s", chain, path);
      position = 0;
    endfunction

    function sample_t random_component();
      return sample_t'(random.range(-amplitude - 1, amplitude));
    endfunction

    function pair_t next_pair();
      pair_t pair;
      case (source)
        SOURCE_FILE: begin
          pair = samples[position];
          position = (position + 1) % samples.size();
        end
        SOURCE_QUEUE: pair = directed.pop_front();
        default: begin
          for (int lane = 0; lane < 2; lane++) begin
            pair[lane].i = random_component();
            pair[lane].q = random_component();
          end
        end
      endcase
      return pair;
    endfunction

    // the pair driven at an edge is present in the cycle that follows it
    task run();
      logic  valid;
      logic  slot;
      pair_t pair;
      vif.tx_valid = 1'b0;
      vif.tx_slot  = 1'b0;
      vif.tx_pair  = '0;
      forever begin
        @(posedge vif.i_clk);
        valid = 1'b0;
        slot  = 1'b0;
        pair  = '0;
        if (source != SOURCE_IDLE && !(source == SOURCE_QUEUE && directed.size() == 0)) begin
          valid = random.chance(valid_percent);
        end
        if (valid) begin
          pair = next_pair();
          slot = slot_count == 0;
          slot_count = slot_count + 1 == slot_pairs ? 0 : slot_count + 1;
        end else if (junk_on_invalid) begin
          pair = pair_t'(random.next());
          slot = random.chance(50);
        end
        vif.tx_valid <= valid;
        vif.tx_slot  <= slot;
        vif.tx_pair  <= pair;
        if (logging)
          log.push_back('{cycle: vif.i_cycle + 1, valid: valid, slot: slot, pair: pair});
      end
    endtask
  endclass

  // DAC transport of one chain: records every cycle and checks that the pair
  // is zero while valid is low
  class ozk_tb_dac_sink;
    int chain;
    virtual ozk_tb_chain_if vif;
    bit checking;
    bit logging;
    int errors;
    longint unsigned valid_pairs;
    record_t log[$];

    function new(int chain_index, virtual ozk_tb_chain_if chain_if);
      chain = chain_index;
      vif = chain_if;
      checking = 1'b0;
      logging = 1'b0;
      errors = 0;
      valid_pairs = 0;
    endfunction

    static function real to_real(sample_t code);
      return real'(code) / 32768.0;
    endfunction

    // sampled at the edge that ends the cycle the pair is present in
    task run();
      forever begin
        @(posedge vif.i_clk);
        if (checking && !vif.dac_valid && vif.dac_pair != '0) begin
          errors++;
          if (errors <= 5) begin
            $display("error: chain %0d cycle %0d o_dac_pair %h while o_dac_valid is low", chain,
                     vif.i_cycle, vif.dac_pair);
          end
        end
        if (vif.dac_valid) valid_pairs++;
        if (logging) begin
          log.push_back('{cycle: vif.i_cycle, valid: vif.dac_valid, slot: 1'b0,
                        pair: vif.dac_pair});
        end
      end
    endtask
  endclass

endpackage
