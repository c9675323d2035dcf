// JOB_STATUS read back to back through two VERIFY jobs of an APB load

localparam int RESULT_BATCH = 4096;
localparam int RESULT_LIMIT = 200000;
localparam int RESULT_READS_AFTER = 64;

typedef struct {
  int busy_reads;
  int start_reads;
  int stale_results;
  int restore_reads;
  int early_results;
  longint unsigned first_early;
  int first_early_phase;
  int first_early_code;
  int idle_reads;
  int wrong_results;
  int wrong_code;
  longint unsigned busy_fall;
  bit idle_first;
  bit busy_again;
} result_watch_t;

// Starts the job with the first transfer of the queue and reads JOB_STATUS
// behind it until RESULT_READS_AFTER reads have shown the job ended.
task automatic watch_job_result(input logic [31:0] command, input err_e code,
                                output result_watch_t watch);
  logic [31:0] status;
  longint unsigned start;
  bit first;
  watch = '{default: 0};
  start = cycle;
  first = 1'b1;
  u_apb.queue_write(REG_JOB_CMD, command);
  while (watch.idle_reads < RESULT_READS_AFTER && cycle < start + RESULT_LIMIT) begin
    for (int n = u_apb.queue.size(); n < RESULT_BATCH; n++) u_apb.queue_read(REG_JOB_STATUS);
    u_apb.run_queue();
    foreach (u_apb.queue_rdata[n]) begin
      if (first) begin
        first = 1'b0;
        continue;
      end
      status = u_apb.queue_rdata[n];
      if (status[0]) begin
        if (watch.idle_reads != 0) watch.busy_again = 1'b1;
        watch.busy_reads++;
        if (status[15:12] == PHASE_RESTORE) watch.restore_reads++;
        if (watch.start_reads == watch.busy_reads - 1 && status[15:12] == PHASE_IDLE) begin
          watch.start_reads++;
          if (status[20:16] != 0) watch.stale_results++;
        end else if (status[20:16] != 0) begin
          if (watch.early_results == 0) begin
            watch.first_early = u_apb.queue_done[n];
            watch.first_early_phase = int'(status[15:12]);
            watch.first_early_code = int'(status[20:16]);
          end
          watch.early_results++;
        end
      end else begin
        if (watch.busy_reads == 0) watch.idle_first = 1'b1;
        if (watch.idle_reads == 0) watch.busy_fall = u_apb.queue_done[n];
        watch.idle_reads++;
        if (status[20:16] != 5'(code)) begin
          if (watch.wrong_results == 0) watch.wrong_code = int'(status[20:16]);
          watch.wrong_results++;
        end
      end
    end
  end
endtask

task automatic check_job_result(input string what, input err_e code, input result_watch_t watch);
  if (watch.idle_first) fail($sformatf("%s: the first JOB_STATUS read after JOB_CMD shows BUSY clear", what));
  if (watch.busy_reads == 0) fail($sformatf("%s: no JOB_STATUS read showed the job", what));
  if (watch.restore_reads == 0) fail($sformatf("%s: no JOB_STATUS read showed PHASE_RESTORE", what));
  if (watch.idle_reads == 0) fail($sformatf("%s: BUSY still set after %0d clocks", what, RESULT_LIMIT));
  if (watch.busy_again) fail($sformatf("%s: BUSY set again after it fell", what));
  if (watch.stale_results != 0) begin
    fail($sformatf("%s: RESULT of the previous job with BUSY set in %0d of the %0d reads before the first phase",
                   what, watch.stale_results, watch.start_reads));
  end
  if (watch.early_results != 0) begin
    fail($sformatf("%s: RESULT %0d with BUSY set in %0d of %0d reads, first in phase %0d at cycle %0d",
                   what, watch.first_early_code, watch.early_results, watch.busy_reads,
                   watch.first_early_phase, watch.first_early));
  end
  if (watch.wrong_results != 0) begin
    fail($sformatf("%s: RESULT %0d with BUSY clear in %0d of %0d reads, expected %0d", what,
                   watch.wrong_code, watch.wrong_results, watch.idle_reads, code));
  end
endtask

task automatic test_job_result();
  result_watch_t rejected;
  result_watch_t rolled_back;
  logic [31:0] data;
  logic [31:0] command;
  int c;

  c = 0;
  foreach (driver[n]) begin
    driver[n].source = SOURCE_RANDOM;
    driver[n].amplitude = 8000;
  end
  u_apb.write(REG_IRQ_ENABLE, 32'h3);
  u_apb.write(REG_ILC_CTRL, 32'h0000_A408);
  u_apb.write(REG_CAP_SETTLE, 32'd64);
  u_apb.write(REG_CAP_REJECT_LIMIT, 32'd0);
  monitor_alignment(c, 1'b1);
  command = 32'(c) << 4 | 32'(JOB_VERIFY);

  // every ORx pair overrange, so the baseline fails on its first repetition
  load_unity(c);
  inject_over = 2'b11;
  watch_job_result(command, ERR_CAP_REJECTS, rejected);
  inject_over = 2'b00;
  check_job_result("VERIFY with overrange", ERR_CAP_REJECTS, rejected);
  wait_job_irq("VERIFY with overrange", 1000);
  expect_job_end("VERIFY with overrange", ERR_CAP_REJECTS);
  expect_read("CAP_REJECTS after the overrange", REG_CAP_REJECTS, 32'h0000_0001);
  expected_log.push_back('{code: ERR_CAP_REJECTS, chain: 2'(c), phase: PHASE_BASELINE});
  check_log(1'b0);

  // the load again, rolled back by a margin no candidate meets
  load_unity(c);
  u_apb.write(REG_MARGIN, 32'hFFFF);
  watch_job_result(command, ERR_NOT_BETTER, rolled_back);
  check_job_result("VERIFY rolled back", ERR_NOT_BETTER, rolled_back);
  wait_job_irq("VERIFY rolled back", 1000);
  expect_job_end("VERIFY rolled back", ERR_NOT_BETTER);
  expected_log.push_back('{code: ERR_NOT_BETTER, chain: 2'(c), phase: PHASE_DECIDE});
  check_log(1'b0);
  u_apb.read(chain_reg(c, CH_STATUS), data);
  if (data[1:0] != SEL_BYPASS) fail($sformatf("live selection %0d after the rollback", data[1:0]));

  finish($sformatf("overrange: %0d busy reads (%0d in PHASE_RESTORE), %0d with a RESULT, BUSY fell at cycle %0d; rollback: %0d busy reads (%0d in PHASE_RESTORE), %0d with a RESULT",
                   rejected.busy_reads, rejected.restore_reads, rejected.early_results,
                   rejected.busy_fall, rolled_back.busy_reads, rolled_back.restore_reads,
                   rolled_back.early_results));
endtask
