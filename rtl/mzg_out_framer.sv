// Builds the three output lanes of nine words per crossing with the crossing-seeded CRC.
module mzg_out_framer
  import mzg_pkg::*;
#(
    parameter mzg_cfg_t CFG = MZG_CFG_DEFAULT,
    parameter type req_t = mzg_sorted_t,
    parameter type sums_t = mzg_sums_t,
    parameter type jets_t = mzg_jets_t,
    parameter type pileup_t = mzg_pu_est_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  mzg_timing_t                             timing_i,
    input  req_t                                    sorted_i     [NUM_ENSEMBLES],
    input  sums_t                                   sums_i,
    input  jets_t                                   jets_i,
    input  pileup_t                                 pileup_i,
    input  logic                                    tag_err_i,
    input  logic                                    jet_tag_err_i,
    output logic        [OUT_LANES-1:0]             out_valid_o,
    output logic        [OUT_LANES-1:0]             out_sof_o,
    output logic        [OUT_LANES-1:0][LANE_W-1:0] out_data_o,
    output logic        [    TAG_W-1:0]             out_tag_o,
    output logic        [    TAG_W-1:0]             out_jet_tag_o
);

  localparam int unsigned CORE_STAGES = 2;
  localparam int unsigned PAD_STAGES = (CFG.framer_stages > CORE_STAGES) ?
      CFG.framer_stages - CORE_STAGES : 0;
  localparam int unsigned PAYLOAD_WORDS = FRAME_WORDS - 1;
  localparam int unsigned OBJECT_LANES = 2;
  localparam int unsigned OBJECTS_PER_LANE = NUM_OBJECTS / OBJECT_LANES;
  localparam int unsigned SUMS_WORD = OBJECTS_PER_LANE;
  localparam int unsigned MET_WORD = OBJECTS_PER_LANE + 1;
  localparam int unsigned TRAILER_WORD = FRAME_WORDS - 1;
  localparam int unsigned FLAGS_LANE = 1;
  localparam int unsigned TAG_ERR_BIT = 9;
  localparam int unsigned PU_BIN_LSB = 10;  // lane 1 word 6
  localparam int unsigned PU_COUNT_LSB = 22;  // lane 1 word 6
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned TRAILER_LOW_W = LANE_W - CRC16_W;
  localparam int unsigned OBJECT_W = $bits(mzg_object_t);
  localparam int unsigned SPLIT_LSB = 16;  // lane 1 word 7
  localparam int unsigned MET_SPLIT_LSB = 24;  // lane 0 word 7
  localparam int unsigned JET_WORD_W = LANE_W - 1;  // below the valid bit
  localparam int unsigned JET_SUMMARY_WORD = NUM_JETS;
  localparam logic [WORD_IDX_W-1:0] TAG_CHECK_WORD = 1;  // tag checker answer arrives

  if (CFG.framer_stages < CORE_STAGES) begin : g_stage_check
    $error(
        "mzg_out_framer needs at least %0d stages, CFG.framer_stages is %0d",
        CORE_STAGES,
        CFG.framer_stages
    );
  end

  if (OBJECTS_PER_LANE + 2 != PAYLOAD_WORDS) begin : g_layout_check
    $error("objects and sums do not fill the output payload words");
  end

  if ((NUM_JETS + 1 != PAYLOAD_WORDS) || (JET_LANE != OBJECT_LANES)
      || (OUT_LANES != OBJECT_LANES + 1)) begin : g_jet_layout_check
    $error("jets do not fill output lane 2");
  end

  // INPUT PADDING
  logic    in_valid_q [PAD_STAGES+1];
  req_t    in_sorted_q[PAD_STAGES+1] [NUM_ENSEMBLES];
  sums_t   in_sums_q  [PAD_STAGES+1];
  jets_t   in_jets_q  [PAD_STAGES+1];
  pileup_t in_pileup_q[PAD_STAGES+1];

  assign in_valid_q[0]  = sorted_i[0].valid;
  assign in_sorted_q[0] = sorted_i;
  assign in_sums_q[0]   = sums_i;
  assign in_jets_q[0]   = jets_i;
  assign in_pileup_q[0] = pileup_i;

  for (genvar s = 0; s < PAD_STAGES; s++) begin : g_pad
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid_q[s+1] <= 1'b0;
      end else begin
        in_valid_q[s+1] <= in_valid_q[s] && !timing_i.flush;
      end
    end

    always_ff @(posedge clk) begin
      in_sorted_q[s+1] <= in_sorted_q[s];
      in_sums_q[s+1]   <= in_sums_q[s];
      in_jets_q[s+1]   <= in_jets_q[s];
      in_pileup_q[s+1] <= in_pileup_q[s];
    end
  end

  req_t    sorted;
  req_t    second_list;
  sums_t   sums;
  jets_t   jet_list;
  pileup_t pileup;
  logic    frame_in;

  assign sorted      = in_sorted_q[PAD_STAGES][0];
  assign second_list = in_sorted_q[PAD_STAGES][1];
  assign sums        = in_sums_q[PAD_STAGES];
  assign jet_list    = in_jets_q[PAD_STAGES];
  assign pileup      = in_pileup_q[PAD_STAGES];
  assign frame_in    = in_valid_q[PAD_STAGES];

  // OBJECT SPLIT
  // List 0 keeps slots 0 to 11-S and list 1 is moved up by 12-S slots into the rest. Both
  // slot counts come from sorter flops, so the shift and the select fit before the frame
  // register.
  typedef mzg_object_t [NUM_OBJECTS-1:0] object_list_t;
  typedef logic [NUM_OBJECTS*OBJECT_W-1:0] object_bits_t;

  logic         [SPLIT_W-1:0] split;
  logic         [SPLIT_W-1:0] first_slots;
  object_list_t               second_moved;
  object_list_t               objects;
  object_bits_t               second_bits;

  assign split = second_list.slots;
  assign first_slots = sorted.slots;
  assign second_bits = object_bits_t'(second_list.objects);
  assign second_moved = object_list_t'(second_bits << (OBJECT_W * 32'(first_slots)));

  always_comb begin
    for (int unsigned n = 0; n < NUM_OBJECTS; n++) begin
      objects[n] = (SPLIT_W'(n) < first_slots) ? sorted.objects[n] : second_moved[n];
    end
  end

  // PAYLOAD WORDS
  logic [OUT_LANES-1:0][PAYLOAD_WORDS-1:0][LANE_W-1:0] payload;

  always_comb begin
    payload = '0;
    for (int unsigned lane = 0; lane < OBJECT_LANES; lane++) begin
      for (int unsigned n = 0; n < OBJECTS_PER_LANE; n++) begin
        payload[lane][n] = objects[lane*OBJECTS_PER_LANE+n];
      end
    end
    payload[0][SUMS_WORD] = {sums.ht, sums.total_et};
    payload[0][MET_WORD] = {8'b0, sums.met_phi, sums.met};
    payload[0][MET_WORD][MET_SPLIT_LSB+:SPLIT_W] = split;
    payload[FLAGS_LANE][SUMS_WORD] = {
      10'b0,
      sorted.pass_count,
      6'b0,
      1'b0,  // tag error, filled in after word 0
      sorted.bank_invalid,
      sorted.bank,
      sorted.overflow,
      sums.cluster_overflow,
      sums.bad_frame,
      sums.unlocked
    };
    payload[FLAGS_LANE][SUMS_WORD][PU_BIN_LSB+:PU_BIN_W] = pileup.bin;
    payload[FLAGS_LANE][SUMS_WORD][PU_COUNT_LSB+:PU_COUNT_W] = pileup.count;

    // Second list flags, all zero without a split
    if (split != '0) begin
      payload[FLAGS_LANE][MET_WORD] = {
        23'b0,
        second_list.bank_invalid,
        second_list.bank,
        second_list.overflow,
        second_list.pass_count
      };
      payload[FLAGS_LANE][MET_WORD][SPLIT_LSB+:SPLIT_W] = split;
    end

    // Jets and their summary
    for (int unsigned n = 0; n < NUM_JETS; n++) begin
      if (jet_list.jets[n].valid) begin
        payload[JET_LANE][n] = {
          1'b1, JET_WORD_W'({jet_list.jets[n].phi, jet_list.jets[n].eta, jet_list.jets[n].et})
        };
      end
    end
    payload[JET_LANE][JET_SUMMARY_WORD] = {
      9'b0, jet_list.pu_en, jet_list.overflow, jet_list.count, jet_list.ht
    };
  end

  // FRAME REGISTER
  logic                                                frame_valid_q;
  logic [OUT_LANES-1:0][PAYLOAD_WORDS-1:0][LANE_W-1:0] frame_q;
  logic [    TAG_W-1:0]                                frame_tag_q;
  logic [    TAG_W-1:0]                                frame_jet_tag_q;
  logic [  CRC16_W-1:0]                                frame_seed_q;
  logic                                                frame_unlocked_q;
  logic                                                frame_bad_q;
  logic                                                frame_invalid_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= frame_in && !timing_i.flush;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_in) begin
      frame_q <= payload;
      frame_tag_q <= sorted.tag;
      frame_jet_tag_q <= jet_list.tag;
      frame_seed_q <= crc16_seed(sorted.tag);
      frame_unlocked_q <= sums.unlocked;
      frame_bad_q <= sums.bad_frame;
      frame_invalid_model_q <= sorted.bank_invalid;
    end
  end

  // WORD SEQUENCER
  logic                                     busy_q;
  logic [WORD_IDX_W-1:0]                    word_q;
  logic [ OUT_LANES-1:0][      CRC16_W-1:0] crc_q;
  logic                                     tag_err_q;
  logic                                     jet_tag_err_q;
  logic                                     advance;
  logic                                     start;
  logic                                     load;
  logic [WORD_IDX_W-1:0]                    next_word;
  logic [ OUT_LANES-1:0][       LANE_W-1:0] next_data;
  logic [ OUT_LANES-1:0][      CRC16_W-1:0] next_crc;
  logic [ OUT_LANES-1:0][       LANE_W-1:0] word_data;
  logic [ OUT_LANES-1:0][TRAILER_LOW_W-1:0] trailer_low;
  logic [  STATUS_W-1:0]                    status_byte;
  logic [  STATUS_W-1:0]                    jet_status_byte;

  // FLUSH
  // A frame whose word 0 is on the ports by the flush cycle runs to its trailer. Only the start
  // of a new frame is held back, so the ports stay plain register outputs.
  assign advance = busy_q && (word_q != WORD_IDX_W'(TRAILER_WORD));
  assign start = frame_valid_q && !timing_i.flush;
  assign load = start || advance;
  assign next_word = start ? '0 : word_q + 1'b1;

  assign status_byte = {4'b0, tag_err_q, frame_invalid_model_q, frame_bad_q, frame_unlocked_q};
  assign jet_status_byte = status_byte | {4'b0, jet_tag_err_q, 3'b0};

  always_comb begin
    for (int unsigned lane = 0; lane < OUT_LANES; lane++) begin
      word_data[lane] = '0;
      for (int unsigned w = 0; w < PAYLOAD_WORDS; w++) begin
        if (next_word == WORD_IDX_W'(w)) begin
          word_data[lane] = frame_q[lane][w];
        end
      end
      if ((lane == FLAGS_LANE) && (next_word == WORD_IDX_W'(SUMS_WORD))) begin
        word_data[lane][TAG_ERR_BIT] = tag_err_q;
      end

      trailer_low[lane] = {
        LANE_ID_W'(lane),
        frame_tag_q == '0,
        1'b0,
        (lane == JET_LANE) ? jet_status_byte : status_byte
      };

      if (next_word == WORD_IDX_W'(TRAILER_WORD)) begin
        next_data[lane] = {crc16_half(crc_q[lane], trailer_low[lane]), trailer_low[lane]};
      end else begin
        next_data[lane] = word_data[lane];
      end
      next_crc[lane] = crc16_word(start ? frame_seed_q : crc_q[lane], word_data[lane]);
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      word_q <= '0;
      out_valid_o <= '0;
      out_sof_o <= '0;
      out_data_o <= '0;
      out_tag_o <= '0;
      out_jet_tag_o <= '0;
    end else if (!load) begin
      busy_q <= 1'b0;
      word_q <= '0;
      out_valid_o <= '0;
      out_sof_o <= '0;
      out_data_o <= '0;
    end else begin
      busy_q <= 1'b1;
      word_q <= next_word;
      out_valid_o <= '1;
      out_sof_o <= {OUT_LANES{start}};
      out_data_o <= next_data;
      if (start) begin
        out_tag_o <= frame_tag_q;
        out_jet_tag_o <= frame_jet_tag_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      crc_q <= next_crc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_err_q <= 1'b0;
      jet_tag_err_q <= 1'b0;
    end else if (start) begin
      tag_err_q <= 1'b0;
      jet_tag_err_q <= 1'b0;
    end else if (busy_q && (word_q == TAG_CHECK_WORD)) begin
      // The tag checker answers in the cycle after word 0
      tag_err_q <= tag_err_i;
      jet_tag_err_q <= jet_tag_err_i;
    end
  end

  // The second list's tag is checked against the first by an assertion
  logic unused_second_list;
  assign unused_second_list = ^{second_list.valid, second_list.tag};

  // The jet list's tag is checked by the tag checker, its valid against list 0 by an assertion
  logic unused_jet_valid;
  assign unused_jet_valid = jet_list.valid;

  // The estimate's valid and tag are checked against list 0 by an assertion
  logic unused_pileup;
  assign unused_pileup = ^{pileup.valid, pileup.tag};

  logic unused_timing;
  assign unused_timing = ^{timing_i.running, timing_i.phase, timing_i.crossing,
                           timing_i.crossing_start, timing_i.orbit_len, timing_i.align_depth,
                           timing_i.resync};

  // ASSERTIONS
  a_sums_beside_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sums_i.valid == sorted_i[0].valid);

  a_lists_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_i[1].valid == sorted_i[0].valid
      && (!sorted_i[0].valid || sorted_i[1].tag == sorted_i[0].tag));

  a_split_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_i[0].valid |-> 32'(sorted_i[0].slots) + 32'(sorted_i[1].slots) == NUM_OBJECTS)
  else $error("object slots of the two lists do not add up to twelve");

  a_jets_beside_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) jets_i.valid == sorted_i[0].valid);

  a_pileup_beside_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pileup_i.valid == sorted_i[0].valid
      && (!sorted_i[0].valid || pileup_i.tag == sorted_i[0].tag))
  else $error("pileup estimate out of step with the sorted list");

  a_sums_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_in |-> sorted.valid && sums.valid && sums.tag == sorted.tag);

  a_one_crossing_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      sorted_i[0].valid |=> !sorted_i[0].valid [* FRAME_WORDS - 1]);

  a_new_frame_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid_q |-> !advance);

  a_tag_err_after_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_err_i || jet_tag_err_i |-> busy_q && word_q == TAG_CHECK_WORD);

  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o == {OUT_LANES{out_valid_o[0]}} && out_sof_o == {OUT_LANES{out_sof_o[0]}});

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_sof_o[0] |-> out_valid_o[0] ##1 (out_valid_o[0] && !out_sof_o[0]) [* PAYLOAD_WORDS]
      ##1 (!out_valid_o[0] || out_sof_o[0]))
  else $error("output frame cut or longer than nine words");

  a_sof_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_sof_o[0] |-> word_q == '0);

  a_flush_no_new_frame :
  assert property (@(posedge clk) disable iff (!rst_n) timing_i.flush |=> !out_sof_o[0])
  else $error("a frame of the old timing started after the flush");

  a_flush_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_i.flush && out_sof_o[0] |=> out_valid_o[0] [* PAYLOAD_WORDS])
  else $error("the frame at the flush cycle was cut");

endmodule
