// Top level of the trigger decision block.
module mzg_top
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    localparam int unsigned APB_ADDR_W = 16,
    localparam int unsigned APB_DATA_W = 32,
    localparam int unsigned APB_STRB_W = APB_DATA_W / 8,
    localparam int unsigned APB_PROT_W = 3,
    localparam int unsigned FC_CODE_W = 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_LANES-1:0]                  link_valid_i,
    input  logic [NUM_LANES-1:0]                  link_sof_i,
    input  logic [NUM_LANES-1:0][     LANE_W-1:0] link_data_i,
    input  logic                                  fc_valid_i,
    input  logic [ FC_CODE_W-1:0]                 fc_code_i,
    output logic [ OUT_LANES-1:0]                 out_valid_o,
    output logic [ OUT_LANES-1:0]                 out_sof_o,
    output logic [ OUT_LANES-1:0][     LANE_W-1:0] out_data_o,
    input  logic [APB_ADDR_W-1:0]                 paddr_i,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [APB_DATA_W-1:0]                 pwdata_i,
    input  logic [APB_STRB_W-1:0]                 pstrb_i,
    input  logic [APB_PROT_W-1:0]                 pprot_i,
    output logic [APB_DATA_W-1:0]                 prdata_o,
    output logic                                  pready_o,
    output logic                                  pslverr_o,
    output logic                                  irq_o
);

  localparam int unsigned LATENCY = latency(CFG);
  localparam int unsigned WP_SEL_W = $clog2(NUM_WP);

  // RESET
  logic rst_sync_n;

  mzg_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  // REGISTERS
  logic [     TAG_W-1:0] reg_orbit_len;
  logic [WORD_IDX_W-1:0] reg_align_depth;
  logic [ NUM_LANES-1:0] reg_lane_mask;
  logic [  CAL_ET_W-1:0] reg_seed_thr;
  logic [  CAL_ET_W-1:0] reg_noise_thr;
  logic [  CAL_ET_W-1:0] reg_ht_thr;
  logic [  WP_SEL_W-1:0] reg_wp_sel;
  logic [    NUM_WP-1:0] reg_wp_mask1;
  logic [   SPLIT_W-1:0] reg_obj_split;
  logic [  CAL_ET_W-1:0] reg_jet_seed_thr;
  logic                  reg_jet_pu_en;
  logic [     SUM_W-1:0] reg_jet_ht_thr;
  logic [  RAW_ET_W-1:0] reg_pu_tower_thr;
  logic [  ETA_ROWS-1:0] reg_pu_ring_mask;
  logic                  lane_counter_clear;

  mzg_rbus_req_t calib_bus_req;
  mzg_rbus_rsp_t calib_bus_rsp;
  mzg_rbus_req_t counters_bus_req;
  mzg_rbus_rsp_t counters_bus_rsp;
  mzg_rbus_req_t model_bus_req;
  mzg_rbus_rsp_t model_bus_rsp[MODEL_RESPONDERS];
  mzg_rbus_req_t monitor_bus_req;
  mzg_rbus_rsp_t monitor_bus_rsp;
  mzg_rbus_req_t pileup_bus_req;
  mzg_rbus_rsp_t pileup_bus_rsp;

  // CONTROL
  mzg_fc_t                   fast_command;
  mzg_timing_t               timing;
  logic                      timing_armed;
  logic    [ORBIT_CNT_W-1:0] orbit_count;
  logic                      misplaced_marker;
  logic                      test_enable;
  logic                      tag_err;
  logic                      jet_tag_err;
  logic                      frame_tag_err;
  logic    [      TAG_W-1:0] out_tag;
  logic    [      TAG_W-1:0] out_jet_tag;

  assign fast_command.valid = fc_valid_i;
  assign fast_command.code  = mzg_fc_code_e'(fc_code_i);

  mzg_control #(
      .CFG(CFG)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .fc_i              (fast_command),
      .orbit_len_i       (reg_orbit_len),
      .align_depth_i     (reg_align_depth),
      .timing_o          (timing),
      .armed_o           (timing_armed),
      .orbit_count_o     (orbit_count),
      .misplaced_marker_o(misplaced_marker),
      .test_enable_o     (test_enable),
      .out_sof_i         (out_sof_o[0]),
      .out_tag_i         (out_tag),
      .out_jet_tag_i     (out_jet_tag),
      .tag_err_o         (tag_err),
      .jet_tag_err_o     (jet_tag_err),
      .frame_tag_err_o   (frame_tag_err)
  );

  // LINK RECEIVER
  mzg_lane_t                     lane_in         [NUM_LANES];
  logic                          lane_mask_in_use[NUM_LANES];
  logic                          rx_word_write   [NUM_LANES];
  logic         [WORD_IDX_W-1:0] rx_word_index   [NUM_LANES];
  logic         [    LANE_W-1:0] rx_word_data    [NUM_LANES];
  mzg_verdict_t                  rx_verdict      [NUM_LANES];
  logic                          rx_frame_good   [NUM_LANES];
  logic                          rx_frame_locked [NUM_LANES];
  logic         [NUM_CLASSES-1:0] rx_class_pulse [NUM_LANES];
  logic                          rx_lock         [NUM_LANES];
  logic         [   PHASE_W-1:0] rx_skew         [NUM_LANES];
  logic                          rx_skew_err     [NUM_LANES];
  logic                          rx_lock_lost    [NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_in
    assign lane_in[lane].valid = link_valid_i[lane];
    assign lane_in[lane].sof   = link_sof_i[lane];
    assign lane_in[lane].data  = link_data_i[lane];
  end

  mzg_link_rx #(
      .CFG(CFG)
  ) u_link_rx (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .timing_i      (timing),
      .lane_i        (lane_in),
      .mask_i        (lane_mask_in_use),
      .word_write_o  (rx_word_write),
      .word_index_o  (rx_word_index),
      .word_data_o   (rx_word_data),
      .verdict_o     (rx_verdict),
      .frame_good_o  (rx_frame_good),
      .frame_locked_o(rx_frame_locked),
      .class_pulse_o (rx_class_pulse),
      .lock_o        (rx_lock),
      .skew_o        (rx_skew),
      .skew_err_o    (rx_skew_err),
      .lock_lost_o   (rx_lock_lost)
  );

  // ALIGNER
  logic                        lane_mask_reg  [NUM_LANES];
  mzg_release_t                release_stream;
  logic                        align_lock_lost;
  mzg_play_t                   play_frames;

  logic [NUM_LANES-1:0]              lock_vector;
  logic [NUM_LANES-1:0][PHASE_W-1:0] skew_vector;
  logic [NUM_LANES-1:0]              skew_err_vector;
  logic [NUM_LANES-1:0][NUM_CLASSES-1:0] class_pulse_vector;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_status
    assign lane_mask_reg[lane]      = reg_lane_mask[lane];
    assign lock_vector[lane]        = rx_lock[lane];
    assign skew_vector[lane]        = rx_skew[lane];
    assign skew_err_vector[lane]    = rx_skew_err[lane];
    assign class_pulse_vector[lane] = rx_class_pulse[lane];
  end

  mzg_aligner #(
      .CFG(CFG)
  ) u_aligner (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .timing_i        (timing),
      .lane_mask_i     (lane_mask_reg),
      .word_write_i    (rx_word_write),
      .word_index_i    (rx_word_index),
      .word_data_i     (rx_word_data),
      .verdict_i       (rx_verdict),
      .frame_good_i    (rx_frame_good),
      .frame_locked_i  (rx_frame_locked),
      .lane_lock_lost_i(rx_lock_lost),
      .play_i          (play_frames),
      .mask_o          (lane_mask_in_use),
      .release_o       (release_stream),
      .lock_lost_o     (align_lock_lost)
  );

  // CALIBRATION
  mzg_cal_word_t cal_stream;

  mzg_calib #(
      .CFG(CFG)
  ) u_calib (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .timing_i  (timing),
      .release_i (release_stream),
      .cal_o     (cal_stream),
      .rbus_req_i(calib_bus_req),
      .rbus_rsp_o(calib_bus_rsp)
  );

  // PILEUP ESTIMATE
  mzg_pileup_t pileup_offsets;
  mzg_pu_est_t pileup_estimate;

  mzg_pileup #(
      .CFG(CFG)
  ) u_pileup (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .timing_i   (timing),
      .release_i  (release_stream),
      .tower_thr_i(reg_pu_tower_thr),
      .ring_mask_i(reg_pu_ring_mask),
      .pileup_o   (pileup_offsets),
      .estimate_o (pileup_estimate),
      .rbus_req_i (pileup_bus_req),
      .rbus_rsp_o (pileup_bus_rsp)
  );

  // CLUSTER FINDER
  mzg_cluster_t cluster_event;

  mzg_cluster #(
      .CFG(CFG)
  ) u_cluster (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .timing_i  (timing),
      .cal_i     (cal_stream),
      .pileup_i  (pileup_offsets),
      .seed_thr_i(reg_seed_thr),
      .cluster_o (cluster_event)
  );

  // FEATURE BUILDER
  mzg_cand_t candidate[NUM_QUADS];

  mzg_feature #(
      .CFG(CFG)
  ) u_feature (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .timing_i (timing),
      .cluster_i(cluster_event),
      .cand_o   (candidate)
  );

  // ENERGY SUMS
  mzg_sums_t energy_sums;

  mzg_energy_sums #(
      .CFG(CFG)
  ) u_energy_sums (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .timing_i   (timing),
      .cluster_i  (cluster_event),
      .noise_thr_i(reg_noise_thr),
      .ht_thr_i   (reg_ht_thr),
      .sums_o     (energy_sums)
  );

  // JET FINDER
  mzg_jets_t jet_list;

  mzg_jet_finder #(
      .CFG(CFG)
  ) u_jet_finder (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .timing_i  (timing),
      .cluster_i (cluster_event),
      .seed_thr_i(reg_jet_seed_thr),
      .pu_en_i   (reg_jet_pu_en),
      .ht_thr_i  (reg_jet_ht_thr),
      .jets_o    (jet_list)
  );

  // MODEL STORES AND JOINT SWAP
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_NODES = num_nodes(CFG);
  localparam int unsigned NUM_LEAVES = num_leaves(CFG);
  localparam int unsigned NUM_TREES = CFG.num_trees;
  localparam int unsigned LEAF_W = CFG.leaf_w;

  logic                                crossing_enter;
  mzg_rbus_req_t                       store_bus_req   [NUM_ENSEMBLES];
  mzg_rbus_rsp_t                       store_bus_rsp   [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0]   swap_ready;
  logic          [NUM_ENSEMBLES-1:0]   cancel_ready;
  logic          [NUM_ENSEMBLES-1:0]   swap_arm;
  logic          [NUM_ENSEMBLES-1:0]   swap_cancel;
  logic          [        TAG_W-1:0]   swap_target;
  logic          [        TAG_W-1:0]   pending_target  [NUM_ENSEMBLES];
  logic          [NUM_ENSEMBLES-1:0]   seal_fail;
  logic          [NUM_ENSEMBLES-1:0]   swap_fired;
  logic          [NUM_ENSEMBLES-1:0]   model_corrected;

  // Every lane starts a crossing on the same cycle, so lane 0 names the entry
  // The engines drop a candidate of the flush cycle, so its crossing has not entered
  assign crossing_enter = candidate[0].active && (candidate[0].slot == '0) && !timing.flush;

  mzg_model_swap #(
      .CFG(CFG)
  ) u_model_swap (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .timing_i        (timing),
      .rbus_req_i      (model_bus_req),
      .rbus_rsp_o      (model_bus_rsp[NUM_ENSEMBLES]),
      .store_req_o     (store_bus_req),
      .store_rsp_i     (store_bus_rsp),
      .xing_enter_i    (crossing_enter),
      .xing_tag_i      (candidate[0].tag),
      .swap_ready_i    (swap_ready),
      .cancel_ready_i  (cancel_ready),
      .pending_target_i(pending_target),
      .swap_arm_o      (swap_arm),
      .swap_cancel_o   (swap_cancel),
      .swap_target_o   (swap_target)
  );

  // The register file merges the answers of both stores and the swap unit
  for (genvar ensemble = 0; ensemble < NUM_ENSEMBLES; ensemble++) begin : g_store_answer
    assign model_bus_rsp[ensemble] = store_bus_rsp[ensemble];
  end

  // ENSEMBLES
  // Ensemble 0 is the release 1.0 classifier, ensemble 1 the tau and photon classifier. Feature
  // lane q feeds engine q of both in the same cycle.
  mzg_score_t score[NUM_ENSEMBLES][NUM_QUADS];

  for (genvar ensemble = 0; ensemble < NUM_ENSEMBLES; ensemble++) begin : g_ensemble
    logic                                                 bank_sel;
    logic                                                 bank_valid;
    logic [NUM_BANKS-1:0][ NUM_NODES-1:0][FEAT_IDX_W-1:0] node_feature;
    logic [NUM_BANKS-1:0][ NUM_NODES-1:0][  THRESH_W-1:0] node_threshold;
    logic [NUM_BANKS-1:0][NUM_LEAVES-1:0][    LEAF_W-1:0] leaf_value;
    logic [NUM_BANKS-1:0][    NUM_WP-1:0][   SCORE_W-1:0] working_point;
    logic [NUM_BANKS-1:0][ NUM_TREES-1:0]                 tree_class;
    logic [NUM_BANKS-1:0][    NUM_WP-1:0]                 wp_select;

    mzg_model_store #(
        .CFG(CFG)
    ) u_model_store (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .timing_i        (timing),
        .rbus_req_i      (store_bus_req[ensemble]),
        .rbus_rsp_o      (store_bus_rsp[ensemble]),
        .xing_enter_i    (crossing_enter),
        .xing_tag_i      (candidate[0].tag),
        .swap_arm_i      (swap_arm[ensemble]),
        .swap_cancel_i   (swap_cancel[ensemble]),
        .swap_target_i   (swap_target),
        .swap_ready_o    (swap_ready[ensemble]),
        .cancel_ready_o  (cancel_ready[ensemble]),
        .pending_target_o(pending_target[ensemble]),
        .bank_sel_o      (bank_sel),
        .bank_valid_o    (bank_valid),
        .node_feature_o  (node_feature),
        .node_threshold_o(node_threshold),
        .leaf_o          (leaf_value),
        .wp_o            (working_point),
        .tree_class_o    (tree_class),
        .wp_select_o     (wp_select),
        .check_fail_o    (seal_fail[ensemble]),
        .swap_fired_o    (swap_fired[ensemble]),
        .scrub_event_o   (model_corrected[ensemble])
    );

    for (genvar engine = 0; engine < NUM_QUADS; engine++) begin : g_engine
      mzg_tree_engine #(
          .CFG(CFG)
      ) u_tree_engine (
          .clk             (clk),
          .rst_n           (rst_sync_n),
          .timing_i        (timing),
          .cand_i          (candidate[engine]),
          .bank_sel_i      (bank_sel),
          .bank_valid_i    (bank_valid),
          .node_feature_i  (node_feature),
          .node_threshold_i(node_threshold),
          .leaf_i          (leaf_value),
          .wp_i            (working_point),
          .tree_class_i    (tree_class),
          .wp_select_i     (wp_select),
          .score_o         (score[ensemble][engine])
      );
    end
  end

  // SORTERS
  // List 0 takes the working point named by WP_SEL of ensemble 0, list 1 any ensemble-1 working
  // point in WP_MASK1. The split gives list 0 the first 12-S object slots and list 1 the last S.
  mzg_sorted_t                          sorted_list   [NUM_ENSEMBLES];
  logic        [NUM_ENSEMBLES-1:0][NUM_WP-1:0] list_wp_mask;
  logic        [NUM_ENSEMBLES-1:0][SPLIT_W-1:0] list_slots;

  assign list_wp_mask[0] = NUM_WP'(1) << reg_wp_sel;
  assign list_wp_mask[1] = reg_wp_mask1;
  assign list_slots[0]   = SPLIT_W'(NUM_OBJECTS) - reg_obj_split;
  assign list_slots[1]   = reg_obj_split;

  for (genvar list = 0; list < NUM_ENSEMBLES; list++) begin : g_sorter
    mzg_sorter #(
        .CFG(CFG)
    ) u_sorter (
        .clk      (clk),
        .rst_n    (rst_sync_n),
        .timing_i (timing),
        .score_i  (score[list]),
        .wp_mask_i(list_wp_mask[list]),
        .slots_i  (list_slots[list]),
        .sorted_o (sorted_list[list])
    );
  end

  // OUTPUT FRAMER
  mzg_out_framer #(
      .CFG(CFG)
  ) u_out_framer (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .timing_i   (timing),
      .sorted_i   (sorted_list),
      .sums_i         (energy_sums),
      .jets_i         (jet_list),
      .pileup_i       (pileup_estimate),
      .tag_err_i      (tag_err),
      .jet_tag_err_i  (jet_tag_err),
      .out_valid_o    (out_valid_o),
      .out_sof_o      (out_sof_o),
      .out_data_o     (out_data_o),
      .out_tag_o      (out_tag),
      .out_jet_tag_o  (out_jet_tag)
  );

  // MONITOR
  logic capture_done;
  logic playback_done;
  logic test_enable_ignored;

  mzg_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .timing_i             (timing),
      .test_enable_i        (test_enable),
      .link_valid_i         (link_valid_i),
      .link_sof_i           (link_sof_i),
      .link_data_i          (link_data_i),
      .lane_skew_i          (skew_vector),
      .out_valid_i          (out_valid_o),
      .out_sof_i            (out_sof_o),
      .out_data_i           (out_data_o),
      .play_o               (play_frames),
      .rbus_req_i           (monitor_bus_req),
      .rbus_rsp_o           (monitor_bus_rsp),
      .capture_done_o       (capture_done),
      .playback_done_o      (playback_done),
      .test_enable_ignored_o(test_enable_ignored)
  );

  // COUNTERS
  mzg_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .class_pulse_i(class_pulse_vector),
      .clear_i      (lane_counter_clear),
      .rbus_req_i   (counters_bus_req),
      .rbus_rsp_o   (counters_bus_rsp)
  );

  // REGISTER FILE
  logic flag_bad_frame;
  logic flag_cluster_overflow;
  logic [NUM_ENSEMBLES-1:0] flag_sorter_overflow;
  logic flag_skew_err;
  logic flag_jet_overflow;

  assign flag_bad_frame        = energy_sums.valid && energy_sums.bad_frame;
  assign flag_cluster_overflow = energy_sums.valid && (|energy_sums.cluster_overflow);
  assign flag_jet_overflow     = jet_list.valid && jet_list.overflow;
  for (genvar list = 0; list < NUM_ENSEMBLES; list++) begin : g_list_flag
    assign flag_sorter_overflow[list] = sorted_list[list].valid && sorted_list[list].overflow;
  end
  // STATUS wants an event, and the per-lane skew errors are levels held until resync
  logic [NUM_LANES-1:0] skew_err_seen_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      skew_err_seen_q <= '0;
    end else begin
      skew_err_seen_q <= skew_err_vector;
    end
  end

  assign flag_skew_err = |(skew_err_vector & ~skew_err_seen_q);

  mzg_regfile #(
      .CFG(CFG)
  ) u_regfile (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .paddr_i             (paddr_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .orbit_len_o         (reg_orbit_len),
      .align_depth_o       (reg_align_depth),
      .lane_mask_o         (reg_lane_mask),
      .seed_thr_o          (reg_seed_thr),
      .noise_thr_o         (reg_noise_thr),
      .ht_thr_o            (reg_ht_thr),
      .wp_sel_o            (reg_wp_sel),
      .wp_mask1_o          (reg_wp_mask1),
      .obj_split_o         (reg_obj_split),
      .jet_seed_thr_o      (reg_jet_seed_thr),
      .jet_pu_en_o         (reg_jet_pu_en),
      .jet_ht_thr_o        (reg_jet_ht_thr),
      .pu_tower_thr_o      (reg_pu_tower_thr),
      .pu_ring_mask_o      (reg_pu_ring_mask),
      .lane_counter_clear_o(lane_counter_clear),
      .timing_i            (timing),
      .armed_i             (timing_armed),
      .orbit_count_i       (orbit_count),
      .lane_lock_i         (lock_vector),
      .lane_skew_i         (skew_vector),
      .lane_skew_err_i     (skew_err_vector),
      .tag_err_i           (frame_tag_err),
      .misplaced_marker_i  (misplaced_marker),
      .bad_frame_i         (flag_bad_frame),
      .lock_lost_i         (align_lock_lost),
      .cluster_overflow_i  (flag_cluster_overflow),
      .sorter_overflow_i   (flag_sorter_overflow),
      .skew_err_i          (flag_skew_err),
      .seal_fail_i         (seal_fail),
      .swap_fired_i        (swap_fired),
      .capture_done_i      (capture_done),
      .playback_done_i     (playback_done),
      .test_enable_ignored_i(test_enable_ignored),
      .jet_overflow_i      (flag_jet_overflow),
      .model_corrected_i   (model_corrected),
      .score_i             (score),
      .calib_req_o         (calib_bus_req),
      .calib_rsp_i         (calib_bus_rsp),
      .counters_req_o      (counters_bus_req),
      .counters_rsp_i      (counters_bus_rsp),
      .model_req_o         (model_bus_req),
      .model_rsp_i         (model_bus_rsp),
      .monitor_req_o       (monitor_bus_req),
      .monitor_rsp_i       (monitor_bus_rsp),
      .pileup_req_o        (pileup_bus_req),
      .pileup_rsp_i        (pileup_bus_rsp)
  );

  // ASSERTIONS
  if (LATENCY > LATENCY_MAX) begin : g_latency_check
    $error("fixed latency %0d exceeds the limit of %0d cycles", LATENCY, LATENCY_MAX);
  end

  a_frames_aligned :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      out_valid_o == {OUT_LANES{out_valid_o[0]}} && out_sof_o == {OUT_LANES{out_sof_o[0]}});

  a_sums_meet_sorter :
  assert property (@(posedge clk) disable iff (!rst_sync_n) sorted_list[0].valid == energy_sums.valid);

  a_jets_meet_sorter :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      jet_list.valid == sorted_list[0].valid &&
      (!jet_list.valid || jet_list.tag == sorted_list[0].tag));

  a_estimate_meets_sorter :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      pileup_estimate.valid == sorted_list[0].valid &&
      (!pileup_estimate.valid || pileup_estimate.tag == sorted_list[0].tag));

  a_lists_together :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      sorted_list[0].valid == sorted_list[1].valid &&
      (!sorted_list[0].valid || sorted_list[0].tag == sorted_list[1].tag));

  a_corrected_known :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !$isunknown(model_corrected));

  a_split_shared :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      sorted_list[0].valid |-> 32'(sorted_list[0].slots) + 32'(sorted_list[1].slots) == NUM_OBJECTS);

  // A crossing dropped by the flush never fires a swap
  a_no_fire_at_flush :
  assert property (@(posedge clk) disable iff (!rst_sync_n) timing.flush |=> swap_fired == '0);

endmodule
