// Jet seeds, pileup-corrected jet ET, the seven highest jets and jet HT of each crossing.
module mzg_jet_finder
  import mzg_pkg::*;
  import mzg_jet_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_cluster_t,
    parameter type rsp_t = mzg_jets_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  mzg_timing_t                timing_i,
    input  req_t                       cluster_i,
    input  logic        [CAL_ET_W-1:0] seed_thr_i,
    input  logic                       pu_en_i,
    input  logic        [   SUM_W-1:0] ht_thr_i,
    output rsp_t                       jets_o
);

  localparam int unsigned OUTPUT_DELAY = sort_ready_delay(CFG);
  localparam int unsigned BALANCE_STAGES = jet_balance(CFG);
  localparam int unsigned EVENT_OFFSET = FRAME_WORDS - 1 + cluster_event_delay(CFG);

  // CONFIGURATION CHECKS
  if (CFG.jet_stages != JET_LOGIC_STAGES) begin : g_stages_mismatch
    $error(
        "jet_stages %0d differs from the %0d stages of jet finder logic",
        CFG.jet_stages,
        JET_LOGIC_STAGES
    );
  end
  if (CFG.jet_stages > OUTPUT_DELAY) begin : g_balance_negative
    $error("jet_stages %0d exceeds the sorted-list delay %0d", CFG.jet_stages, OUTPUT_DELAY);
  end

  // REGISTERS OF THE CROSSING
  // The cluster event of crossing N comes EVENT_OFFSET cycles after P(N) + ALIGN_DEPTH.
  typedef struct packed {
    logic [CAL_ET_W-1:0] seed_thr;
    logic                pu_en;
    logic [SUM_W-1:0]    ht_thr;
  } settings_t;

  settings_t                 settings_now;
  settings_t                 settings;
  logic          [TAG_W-1:0] settings_crossing;
  jet_crossing_t             crossing;

  assign settings_now = '{seed_thr: seed_thr_i, pu_en: pu_en_i, ht_thr: ht_thr_i};

  mzg_crossing_sample #(
      .value_t(settings_t),
      .OFFSET (EVENT_OFFSET)
  ) u_settings (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing_i  (timing_i),
      .value_i   (settings_now),
      .value_o   (settings),
      .crossing_o(settings_crossing)
  );

  assign crossing = '{
          tag: cluster_i.tag,
          seed_thr: settings.seed_thr,
          pu_en: settings.pu_en,
          ht_thr: settings.ht_thr
      };

  // ROW-GROUP STREAM AND SEED COLUMNS
  jet_batch_t batch;

  mzg_jet_stream #(
      .req_t(req_t),
      .rsp_t(jet_batch_t)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_i   (timing_i.flush),
      .cluster_i (cluster_i),
      .crossing_i(crossing),
      .batch_o   (batch)
  );

  // JET ET OF EACH LANE
  jet_entry_t lane_jet[LANES];

  for (genvar b = 0; b < LANES; b++) begin : g_lane
    mzg_jet_energy #(
        .req_t(jet_cand_t),
        .rsp_t(jet_entry_t)
    ) u_energy (
        .clk    (clk),
        .rst_n  (rst_n),
        .cand_i (batch.cands[b]),
        .pu_en_i(batch.crossing.pu_en),
        .jet_o  (lane_jet[b])
    );
  end

  typedef struct packed {
    logic          first;
    logic          last;
    jet_crossing_t crossing;
  } batch_side_t;

  logic        [ENERGY_STAGES-1:0] lane_valid_q;
  batch_side_t                     lane_side_q  [ENERGY_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else if (timing_i.flush) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[ENERGY_STAGES-2:0], batch.valid};
    end
  end

  always_ff @(posedge clk) begin
    lane_side_q[0] <= '{first: batch.first, last: batch.last, crossing: batch.crossing};
    for (int unsigned s = 1; s < ENERGY_STAGES; s++) begin
      lane_side_q[s] <= lane_side_q[s-1];
    end
  end

  logic        lane_valid;
  batch_side_t lane_side;

  assign lane_valid = lane_valid_q[ENERGY_STAGES-1];
  assign lane_side  = lane_side_q[ENERGY_STAGES-1];

  // TOP SEVEN
  logic       list_done;
  jet_entry_t list      [NUM_JETS];

  mzg_jet_merge #(
      .LANE_COUNT   (LANES),
      .ARRIVAL_COUNT(ARRIVALS),
      .LIST_LEN     (NUM_JETS),
      .entry_t      (jet_entry_t)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush_i      (timing_i.flush),
      .batch_valid_i(lane_valid),
      .batch_first_i(lane_side.first),
      .batch_last_i (lane_side.last),
      .lane_i       (lane_jet),
      .done_o       (list_done),
      .list_o       (list)
  );

  // COUNT AND JET HT
  // Every counted jet counts, not only the seven sent. The sums run one stage behind the
  // merge, so the list is read in its second cycle, before the next crossing's first batch.
  logic [     LANES-1:0][JET_ET_W-1:0] ht_part;
  logic [LANE_CNT_W-1:0]               count_part;

  always_comb begin
    count_part = '0;
    for (int unsigned b = 0; b < LANES; b++) begin
      ht_part[b] = (lane_jet[b].valid && lane_jet[b].et >= lane_side.crossing.ht_thr) ?
          lane_jet[b].et : '0;
      count_part = count_part + LANE_CNT_W'(lane_jet[b].valid);
    end
  end

  logic        [ SUM_STAGES-1:0]                sum_valid_q;
  batch_side_t                                  sum_side_q  [  SUM_STAGES];
  logic        [      LANES-1:0][ JET_ET_W-1:0] ht_part_q;
  logic        [    LANES/2-1:0][HT_PAIR_W-1:0] ht_pair_q;
  logic        [            1:0][HT_PART_W-1:0] ht_half_q;
  logic        [ LANE_CNT_W-1:0]                count_part_q[SUM_STAGES-1];
  logic        [   HT_ACC_W-1:0]                ht_acc_q;
  logic        [JET_COUNT_W-1:0]                count_acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else if (timing_i.flush) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= {sum_valid_q[SUM_STAGES-2:0], lane_valid};
    end
  end

  always_ff @(posedge clk) begin
    sum_side_q[0] <= lane_side;
    for (int unsigned s = 1; s < SUM_STAGES; s++) begin
      sum_side_q[s] <= sum_side_q[s-1];
    end
    ht_part_q       <= ht_part;
    count_part_q[0] <= lane_valid ? count_part : '0;
    for (int unsigned s = 1; s < SUM_STAGES - 1; s++) begin
      count_part_q[s] <= count_part_q[s-1];
    end
    for (int unsigned h = 0; h < LANES / 2; h++) begin
      ht_pair_q[h] <= HT_PAIR_W'(ht_part_q[2*h]) + HT_PAIR_W'(ht_part_q[2*h+1]);
    end
    for (int unsigned h = 0; h < 2; h++) begin
      ht_half_q[h] <= HT_PART_W'(ht_pair_q[2*h]) + HT_PART_W'(ht_pair_q[2*h+1]);
    end
    if (sum_valid_q[SUM_STAGES-2]) begin
      ht_acc_q <= (sum_side_q[SUM_STAGES-2].first ? '0 : ht_acc_q) + HT_ACC_W'(ht_half_q[0])
          + HT_ACC_W'(ht_half_q[1]);
      count_acc_q <= (sum_side_q[SUM_STAGES-2].first ? '0 : count_acc_q)
          + JET_COUNT_W'(count_part_q[SUM_STAGES-2]);
    end
  end

  logic acc_last;

  assign acc_last = sum_valid_q[SUM_STAGES-1] && sum_side_q[SUM_STAGES-1].last;

  // OUTPUT REGISTER
  rsp_t ready_jets;

  always_comb begin
    ready_jets       = '0;
    ready_jets.valid = 1'b1;
    ready_jets.tag   = sum_side_q[SUM_STAGES-1].crossing.tag;
    for (int unsigned k = 0; k < NUM_JETS; k++) begin
      if (list[k].valid) begin
        ready_jets.jets[k].valid = 1'b1;
        ready_jets.jets[k].phi   = ~list[k].phi_n;
        ready_jets.jets[k].eta   = ~list[k].eta_n;
        ready_jets.jets[k].et    = list[k].et;
      end
    end
    ready_jets.count    = count_acc_q;
    ready_jets.overflow = count_acc_q > JET_COUNT_W'(NUM_JETS);
    ready_jets.ht       = (ht_acc_q[HT_ACC_W-1:SUM_W] != '0) ? '1 : ht_acc_q[SUM_W-1:0];
    ready_jets.pu_en    = sum_side_q[SUM_STAGES-1].crossing.pu_en;
  end

  logic out_valid_q;
  rsp_t out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= acc_last && !timing_i.flush;
      if (acc_last) begin
        out_q <= ready_jets;
      end
    end
  end

  // BALANCING DELAY
  // Data registers load only with a valid crossing and are reset, so the list reads zero
  // until the first crossing arrives and then holds between crossings.
  if (BALANCE_STAGES == 0) begin : g_no_balance
    always_comb begin
      jets_o       = out_q;
      jets_o.valid = out_valid_q;
    end
  end else begin : g_balance
    logic balance_valid;
    rsp_t balance_jets;

    mzg_delay_line #(
        .data_t(rsp_t),
        .DEPTH (BALANCE_STAGES)
    ) u_balance (
        .clk    (clk),
        .rst_n  (rst_n),
        .flush_i(timing_i.flush),
        .valid_i(out_valid_q),
        .data_i (out_q),
        .valid_o(balance_valid),
        .data_o (balance_jets)
    );

    always_comb begin
      jets_o       = balance_jets;
      jets_o.valid = balance_valid;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{
      settings_crossing,
      timing_i.running,
      timing_i.phase,
      timing_i.crossing,
      timing_i.crossing_start,
      timing_i.orbit_len,
      timing_i.resync,
      sum_side_q[SUM_STAGES-1].crossing.seed_thr,
      sum_side_q[SUM_STAGES-1].crossing.ht_thr
  };

  // ASSERTIONS
  // verilog_format: off
  a_settings_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_i.valid && !timing_i.flush |-> settings_crossing == cluster_i.tag)
  else $error("jet registers taken for another crossing than the cluster event's");

  a_event_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || timing_i.flush)
      cluster_i.valid |=> !cluster_i.valid [* FRAME_WORDS - 1])
  else $error("cluster events closer than one crossing");

  property p_latency;
    logic [TAG_W-1:0] tag;
    @(posedge clk) disable iff (!rst_n || timing_i.flush)
    (cluster_i.valid && !timing_i.flush, tag = cluster_i.tag)
    |-> ##OUTPUT_DELAY (jets_o.valid && jets_o.tag == tag);
  endproperty

  a_latency :
  assert property (p_latency)
  else $error("jet list missing or out of step with its cluster event");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cluster_i.valid || timing_i.flush |-> ##OUTPUT_DELAY !jets_o.valid)
  else $error("jet list without a cluster event, or from one that met the flush");

  a_valid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      jets_o.valid |=> !jets_o.valid [* FRAME_WORDS - 1])
  else $error("jet lists closer than one crossing");

  a_list_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_last |-> $past(list_done) && $past(lane_side.crossing.tag, SUM_STAGES)
      == sum_side_q[SUM_STAGES-1].crossing.tag)
  else $error("jet sums and jet list of different crossings");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      jets_o.valid |-> jets_o.count <= JET_COUNT_W'(MAX_JETS)
      && jets_o.overflow == (jets_o.count > JET_COUNT_W'(NUM_JETS)))
  else $error("jet count above 30 or overflow flag inconsistent with it");

  for (genvar k = 0; k < NUM_JETS; k++) begin : g_assert_jet
    a_jet_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        jets_o.valid |-> jets_o.jets[k].valid == (jets_o.count > JET_COUNT_W'(k))
        && (jets_o.jets[k].valid || jets_o.jets[k] == '0))
    else $error("jet %0d valid does not match the count", k);

    if (k + 1 < NUM_JETS) begin : g_order
      a_jet_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          jets_o.valid && jets_o.jets[k+1].valid |->
          (jets_o.jets[k].et > jets_o.jets[k+1].et)
          || ((jets_o.jets[k].et == jets_o.jets[k+1].et)
          && ({jets_o.jets[k].eta, jets_o.jets[k].phi}
          < {jets_o.jets[k+1].eta, jets_o.jets[k+1].phi})))
      else $error("jets %0d and %0d out of rank order", k, k + 1);
    end
  end
  // verilog_format: on

endmodule
