// Random crossings of seed lanes through the jet merge with its property checker attached.
module tb_jet_merge_sva
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter int unsigned CROSSINGS = 600
);

  localparam int unsigned ENTRY_W = $bits(jet_entry_t);
  localparam int unsigned WATCHDOG_CYCLES = CROSSINGS * 40 + 1000;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   flush;
  logic                                   batch_valid;
  logic                                   batch_first;
  logic                                   batch_last;
  jet_entry_t                             lane        [   LANES];
  logic       [   LANES-1:0][ENTRY_W-1:0] lane_packed;
  logic       [ ENTRY_W-1:0]              watch;
  logic                                   done;
  jet_entry_t                             list        [NUM_JETS];
  logic       [NUM_JETS-1:0][ENTRY_W-1:0] list_packed;

  mzg_jet_merge #(
      .LANE_COUNT   (LANES),
      .ARRIVAL_COUNT(ARRIVALS),
      .LIST_LEN     (NUM_JETS),
      .entry_t      (jet_entry_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (flush),
      .batch_valid_i(batch_valid),
      .batch_first_i(batch_first),
      .batch_last_i (batch_last),
      .lane_i       (lane),
      .done_o       (done),
      .list_o       (list)
  );

  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      lane_packed[j] = batch_valid ? lane[j] : '0;
    end
    for (int i = 0; i < int'(NUM_JETS); i++) begin
      list_packed[i] = list[i];
    end
  end

  mzg_jet_merge_sva #(
      .LANE_COUNT(LANES),
      .LIST_LEN  (NUM_JETS),
      .ENTRY_W   (ENTRY_W)
  ) u_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (flush),
      .batch_valid_i(batch_valid),
      .batch_first_i(batch_first),
      .batch_last_i (batch_last),
      .lane_i       (lane_packed),
      .watch_i      (watch),
      .done_i       (done),
      .list_i       (list_packed)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: stimulus still running after %0d cycles", cycle);
    end
  end

  // CROSSING STIMULUS
  // Eight batches of a crossing, one per group of three rows. Seeds of a group sit in distinct
  // blocks, at most six a group, with ET drawn narrow now and then so that ties are common, and
  // rising from group to group now and then so that a batch moves every held jet down.
  jet_entry_t plan[GROUPS][LANES];
  jet_entry_t picks[$];

  task automatic plan_crossing();
    int unsigned seeds;
    int unsigned most;
    bit          narrow;
    bit          full;
    bit          rising;
    narrow = $urandom_range(2) == 0;
    full   = $urandom_range(2) == 0;
    rising = $urandom_range(3) == 0;
    most   = $urandom_range(ARRIVALS);
    picks.delete();
    for (int g = 0; g < int'(GROUPS); g++) begin
      seeds = full ? ARRIVALS : $urandom_range(most);
      for (int b = 0; b < int'(LANES); b++) begin
        plan[g][b] = '0;
      end
      for (int s = 0; s < int'(seeds); s++) begin
        int unsigned b;
        do begin
          b = $urandom_range(LANES - 1);
        end while (plan[g][b].valid);
        plan[g][b].valid = 1'b1;
        plan[g][b].et = narrow ? JET_ET_W'($urandom_range(1, 6)) :
            JET_ET_W'($urandom_range(1, 65535));
        if (rising) begin
          plan[g][b].et = JET_ET_W'(8000 * g + $urandom_range(1, narrow ? 3 : 7999));
        end
        plan[g][b].eta_n = ~ETA_W'(GROUP_ROWS * g + $urandom_range(GROUP_ROWS - 1));
        plan[g][b].phi_n = ~PHI_W'(BLOCK_COLS * b + $urandom_range(BLOCK_COLS - 1));
        picks.push_back(plan[g][b]);
      end
    end
  endtask

  task automatic idle();
    batch_valid <= 1'b0;
    batch_first <= 1'b0;
    batch_last  <= 1'b0;
    flush       <= 1'b0;
    for (int b = 0; b < int'(LANES); b++) begin
      lane[b] <= jet_entry_t'(ENTRY_W'($urandom));
    end
  endtask

  int unsigned flushed = 0;

  task automatic send_crossing(input bit cut);
    int unsigned cut_at;
    cut_at = cut ? $urandom_range(GROUPS + 1) : GROUPS + 2;
    for (int g = 0; g < int'(GROUPS); g++) begin
      if (g == int'(cut_at)) begin
        idle();
        flush <= 1'b1;
        flushed++;
        @(posedge clk);
        return;
      end
      batch_valid <= 1'b1;
      batch_first <= g == 0;
      batch_last  <= g == int'(GROUPS) - 1;
      flush       <= 1'b0;
      for (int b = 0; b < int'(LANES); b++) begin
        lane[b] <= plan[g][b];
      end
      @(posedge clk);
    end
    if (cut_at >= GROUPS) begin
      idle();
      flush <= cut_at == GROUPS;
      flushed += 32'(cut_at == GROUPS);
      @(posedge clk);
    end
  endtask

  // SEQUENCE
  // The watch changes only in a gap long enough for the last list to be done, and is then an
  // entry of the next crossing, or now and then any value.
  int unsigned passed;
  int unsigned failed;

  initial begin
    rst_n = 1'b0;
    watch = '0;
    idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < int'(CROSSINGS); n++) begin
      plan_crossing();
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(
            3, 12
        )) begin
          idle();
          @(posedge clk);
        end
        if (picks.size() != 0 && $urandom_range(4) != 0) begin
          watch <= picks[$urandom_range(picks.size()-1)];
        end else begin
          watch <= ENTRY_W'($urandom);
        end
      end
      send_crossing($urandom_range(24) == 0);
    end
    idle();
    repeat (6) @(posedge clk);

    passed = u_sva.lists;
    failed = u_sva.failures;
    $display("lists %0d, lists of more than seven jets %0d, crossings cut by a flush %0d",
             u_sva.lists, u_sva.full_lists, flushed);
    // A flush cuts its own crossing and can drop the list of the one before
    if (u_sva.lists + 2 * flushed < CROSSINGS || u_sva.full_lists == 0 || flushed == 0) begin
      $error("expected %0d lists less those cut, some above seven jets and some cut", CROSSINGS);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "jet merge properties failed");
    end
    $finish;
  end

endmodule
