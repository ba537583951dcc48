// Order, working-point mask, pass count and top-twelve properties of the sorter output.
module mzg_sorter_sva
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush_i,
    input mzg_score_t                 score_i    [NUM_QUADS],
    input logic        [  NUM_WP-1:0] wp_mask_i,               // sampled at slot 0
    input logic        [ SPLIT_W-1:0] slots_i,                 // sampled at slot 0
    input mzg_sorted_t                sorted_i,
    input logic        [   ETA_W-1:0] watch_eta_i,             // sampled at slot 0
    input logic        [   PHI_W-1:0] watch_phi_i,             // sampled at slot 0
    input logic        [OBJ_ET_W-1:0] watch_et3_i              // sampled at slot 0
);

  localparam int unsigned STAGES = CFG.sorter_stages;
  localparam int unsigned KEY_W = OBJ_ET_W + ETA_W + PHI_W;
  localparam int unsigned COUNT_W = PASS_CNT_W + 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.seeds_per_quad - 1);

  // Larger sorts first, ties go to the lower eta*32+phi
  function automatic logic [KEY_W-1:0] key(logic [OBJ_ET_W-1:0] et3, logic [ETA_W-1:0] eta,
                                           logic [PHI_W-1:0] phi);
    return {et3, ~{eta, phi}};
  endfunction

  // CROSSING OBSERVER
  logic                        first;
  logic                        last;
  logic        [   NUM_WP-1:0] mask;
  logic        [   NUM_WP-1:0] mask_q;
  logic        [  SPLIT_W-1:0] slots;
  logic        [  SPLIT_W-1:0] slots_q;
  logic        [    ETA_W-1:0] watch_eta;
  logic        [    PHI_W-1:0] watch_phi;
  logic        [ OBJ_ET_W-1:0] watch_et3;
  logic        [    ETA_W-1:0] watch_eta_q;
  logic        [    PHI_W-1:0] watch_phi_q;
  logic        [ OBJ_ET_W-1:0] watch_et3_q;
  logic        [    KEY_W-1:0] watch_key;
  logic        [NUM_QUADS-1:0] pass;
  logic        [NUM_QUADS-1:0] hit;
  logic        [NUM_QUADS-1:0] ahead;
  logic        [  COUNT_W-1:0] count_now;
  logic        [  COUNT_W-1:0] ahead_now;
  logic                        seen_now;
  mzg_object_t                 object_now;
  logic        [  COUNT_W-1:0] count_q;
  logic        [  COUNT_W-1:0] ahead_q;
  logic                        seen_q;
  mzg_object_t                 object_q;
  logic        [    TAG_W-1:0] tag_q;

  assign first = score_i[0].active && (score_i[0].slot == '0);
  assign last = score_i[0].active && (score_i[0].slot == LAST_SLOT);
  assign mask = first ? wp_mask_i : mask_q;
  assign slots = first ? slots_i : slots_q;
  assign watch_eta = first ? watch_eta_i : watch_eta_q;
  assign watch_phi = first ? watch_phi_i : watch_phi_q;
  assign watch_et3 = first ? watch_et3_i : watch_et3_q;
  assign watch_key = key(watch_et3, watch_eta, watch_phi);

  always_comb begin
    count_now  = first ? '0 : count_q;
    ahead_now  = first ? '0 : ahead_q;
    seen_now   = first ? 1'b0 : seen_q;
    object_now = first ? '0 : object_q;
    for (int j = 0; j < NUM_QUADS; j++) begin
      pass[j] = score_i[j].active && score_i[j].valid && !score_i[j].bank_invalid &&
          ((score_i[j].wp_pass & mask) != '0);
      hit[j] = pass[j] && (score_i[j].eta == watch_eta) && (score_i[j].phi == watch_phi) &&
          (score_i[j].et3 == watch_et3);
      ahead[j] = pass[j] && (key(score_i[j].et3, score_i[j].eta, score_i[j].phi) > watch_key);
      count_now = count_now + COUNT_W'(pass[j]);
      ahead_now = ahead_now + COUNT_W'(ahead[j]);
      if (hit[j]) begin
        seen_now = 1'b1;
        object_now.valid = 1'b1;
        object_now.quality = score_i[j].quality;
        object_now.wp_pass = score_i[j].wp_pass;
        object_now.phi = score_i[j].phi;
        object_now.eta = score_i[j].eta;
        object_now.et3 = score_i[j].et3;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q      <= '0;
      slots_q     <= '0;
      watch_eta_q <= '0;
      watch_phi_q <= '0;
      watch_et3_q <= '0;
      count_q     <= '0;
      ahead_q     <= '0;
      seen_q      <= 1'b0;
      object_q    <= '0;
      tag_q       <= '0;
    end else if (score_i[0].active) begin
      mask_q      <= mask;
      slots_q     <= slots;
      watch_eta_q <= watch_eta;
      watch_phi_q <= watch_phi;
      watch_et3_q <= watch_et3;
      count_q     <= count_now;
      ahead_q     <= ahead_now;
      seen_q      <= seen_now;
      object_q    <= object_now;
      if (first) begin
        tag_q <= score_i[0].tag;
      end
    end
  end

  // A flush drops the crossing in flight, so no list is due for it
  logic aborted;
  logic aborted_q;

  assign aborted = flush_i || (aborted_q && !first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else begin
      aborted_q <= aborted;
    end
  end

  // EXPECTED OUTPUT
  // A crossing is held from its last slot until its sorted list leaves.
  logic        [  STAGES-1:0] due_q;
  logic        [ COUNT_W-1:0] exp_count_q;
  logic        [ COUNT_W-1:0] exp_ahead_q;
  logic                       exp_seen_q;
  mzg_object_t                exp_object_q;
  logic        [  NUM_WP-1:0] exp_mask_q;
  logic        [ SPLIT_W-1:0] exp_slots_q;
  logic        [   ETA_W-1:0] exp_eta_q;
  logic        [   PHI_W-1:0] exp_phi_q;
  logic        [OBJ_ET_W-1:0] exp_et3_q;
  logic        [   TAG_W-1:0] exp_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q        <= '0;
      exp_count_q  <= '0;
      exp_ahead_q  <= '0;
      exp_seen_q   <= 1'b0;
      exp_object_q <= '0;
      exp_mask_q   <= '0;
      exp_slots_q  <= '0;
      exp_eta_q    <= '0;
      exp_phi_q    <= '0;
      exp_et3_q    <= '0;
      exp_tag_q    <= '0;
    end else begin
      due_q <= flush_i ? '0 : STAGES'({due_q, last && !aborted});
      if (last) begin
        exp_count_q  <= count_now;
        exp_ahead_q  <= ahead_now;
        exp_seen_q   <= seen_now;
        exp_object_q <= object_now;
        exp_mask_q   <= mask;
        exp_slots_q  <= slots;
        exp_eta_q    <= watch_eta;
        exp_phi_q    <= watch_phi;
        exp_et3_q    <= watch_et3;
        exp_tag_q    <= first ? score_i[0].tag : tag_q;
      end
    end
  end

  // OUTPUT CHECKS
  logic                              out_valid;
  logic [NUM_OBJECTS-1:0][KEY_W-1:0] out_key;
  logic [NUM_OBJECTS-1:0]            ordered;
  logic [NUM_OBJECTS-1:0]            filled;
  logic [NUM_OBJECTS-1:0]            clean;
  logic [NUM_OBJECTS-1:0]            wp_ok;
  logic [NUM_OBJECTS-1:0]            at_watch;
  logic [NUM_OBJECTS-1:0]            is_watched;
  logic [    COUNT_W-1:0]            at_watch_count;
  logic                              count_ok;
  logic                              placed_ok;
  logic                              absent_ok;
  logic                              once_ok;
  logic                              tag_ok;

  assign out_valid = sorted_i.valid;

  always_comb begin
    at_watch_count = '0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      out_key[i] = key(sorted_i.objects[i].et3, sorted_i.objects[i].eta, sorted_i.objects[i].phi);
      filled[i] = sorted_i.objects[i].valid == (32'(exp_count_q) > i);
      clean[i] = sorted_i.objects[i].valid || (sorted_i.objects[i] == '0);
      wp_ok[i] = !sorted_i.objects[i].valid || ((sorted_i.objects[i].wp_pass & exp_mask_q) != '0);
      at_watch[i] = sorted_i.objects[i].valid && (sorted_i.objects[i].eta == exp_eta_q) &&
          (sorted_i.objects[i].phi == exp_phi_q);
      is_watched[i] = at_watch[i] && (sorted_i.objects[i].et3 == exp_et3_q);
      at_watch_count = at_watch_count + COUNT_W'(at_watch[i]);
    end
    for (int i = 0; i < NUM_OBJECTS - 1; i++) begin
      ordered[i] = !sorted_i.objects[i+1].valid ||
          (sorted_i.objects[i].valid && (out_key[i] > out_key[i+1]));
    end
    ordered[NUM_OBJECTS-1] = 1'b1;
    count_ok = (32'(sorted_i.pass_count) == 32'(exp_count_q)) &&
        (sorted_i.overflow == (32'(exp_count_q) > 32'(exp_slots_q))) &&
        (sorted_i.slots == exp_slots_q);
    placed_ok = !exp_seen_q || (32'(exp_ahead_q) >= NUM_OBJECTS) ||
        (sorted_i.objects[exp_ahead_q[3:0]] == exp_object_q);
    absent_ok = exp_seen_q || (is_watched == '0);
    once_ok = (at_watch_count <= COUNT_W'(1));
    tag_ok = (sorted_i.tag == exp_tag_q);
  end

  // ASSERTIONS
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (out_valid == due_q[STAGES-1]);
      if (out_valid) begin
        assert (count_ok);
        assert (ordered == '1);
        assert (filled == '1);
        assert (clean == '1);
        assert (wp_ok == '1);
        assert (placed_ok);
        assert (absent_ok);
        assert (once_ok);
        assert (tag_ok);
      end
    end
  end
`else
  int unsigned failures = 0;
  int unsigned lists = 0;
  int unsigned watched_placed = 0;
  int unsigned overflowed = 0;

  a_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == due_q[STAGES-1])
  else begin
    failures++;
    $error("a_on_time");
  end

  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count_ok)
  else begin
    failures++;
    $error("a_pass_count: %0d seen, %0d reported", exp_count_q, sorted_i.pass_count);
  end

  a_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (ordered == '1))
  else begin
    failures++;
    $error("a_ordered");
  end

  a_filled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (filled == '1) && (clean == '1))
  else begin
    failures++;
    $error("a_filled");
  end

  a_working_point :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (wp_ok == '1))
  else begin
    failures++;
    $error("a_working_point");
  end

  a_watched_placed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> placed_ok && absent_ok)
  else begin
    failures++;
    $error("a_watched_placed");
  end

  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> once_ok)
  else begin
    failures++;
    $error("a_no_duplicate");
  end

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> tag_ok)
  else begin
    failures++;
    $error("a_tag");
  end

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      lists <= lists + 1;
      watched_placed <= watched_placed + 32'(exp_seen_q && (32'(exp_ahead_q) < NUM_OBJECTS));
      overflowed <= overflowed + 32'(sorted_i.overflow);
    end
  end
`endif

endmodule
