// Shared configuration, payload types and latency arithmetic of the trigger block.
package mzg_pkg;

  // GEOMETRY
  localparam int unsigned NUM_LANES       = 48;
  localparam int unsigned LANE_W          = 32;
  localparam int unsigned FRAME_WORDS     = 9;
  localparam int unsigned TOWER_WORDS     = 8;
  localparam int unsigned ETA_ROWS        = 24;
  localparam int unsigned PHI_COLS        = 32;
  localparam int unsigned NUM_QUADS       = 4;
  localparam int unsigned QUAD_COLS       = 8;
  localparam int unsigned LANES_PER_QUAD  = 12;
  localparam int unsigned ETA_W           = 5;
  localparam int unsigned PHI_W           = 5;
  localparam int unsigned WORD_IDX_W      = 4;
  localparam int unsigned PHASE_W         = 4;
  localparam int unsigned TAG_W           = 12;
  localparam int unsigned ORBIT_CNT_W     = 32;
  localparam int unsigned MAX_SKEW        = 8;
  localparam int unsigned ORBIT_LEN_RESET = 3564;
  localparam int unsigned LANE_ID_W       = 6;
  localparam int unsigned CRC16_W         = 16;
  localparam int unsigned NUM_CLASSES     = 5;

  // TOWERS
  localparam int unsigned RAW_ET_W    = 10;
  localparam int unsigned CAL_ET_W    = 12;
  localparam int unsigned HAD_W       = 3;
  localparam int unsigned QUAL_W      = 2;
  localparam int unsigned NUM_BINS    = 16;
  localparam int unsigned NUM_EDGES   = 15;
  localparam int unsigned FACTOR_W    = 12;
  localparam int unsigned FACTOR_FRAC = 9;
  localparam logic [QUAL_W-1:0] QUAL_ZEROED = 2'd3;

  // FEATURES, MODEL AND OBJECTS
  localparam int unsigned NUM_FEATURES = 16;
  localparam int unsigned FEATURE_W    = 16;
  localparam int unsigned FEAT_IDX_W   = 4;
  localparam int unsigned THRESH_W     = 16;
  localparam int unsigned NUM_WP       = 4;
  localparam int unsigned SCORE_W      = 17;
  localparam int unsigned NUM_OBJECTS  = 12;
  localparam int unsigned OBJ_ET_W     = 16;
  localparam int unsigned SUM_W        = 16;
  localparam int unsigned MET_PHI_W    = 8;
  localparam int unsigned MAX_SEEDS    = 9;
  localparam int unsigned SLOT_W       = 4;
  localparam int unsigned PASS_CNT_W   = 6;
  localparam int unsigned LATENCY_MAX  = 54;

  // ENSEMBLES AND OBJECT SPLIT
  localparam int unsigned NUM_ENSEMBLES = 2;
  localparam int unsigned NUM_SCORES    = 2;   // score 0 over class-0 trees, score 1 over class-1
  localparam int unsigned SPLIT_W       = 4;   // OBJ_SPLIT, 0 to NUM_OBJECTS

  // MODEL WINDOW
  localparam int unsigned MODEL_RESPONDERS = NUM_ENSEMBLES + 1;  // both stores and the swap unit

  // JETS
  localparam int unsigned NUM_JETS        = 7;   // jets sent on output lane 2
  localparam int unsigned JET_ET_W        = 16;  // 0.5 GeV, saturating
  localparam int unsigned JET_RAW_W       = 19;  // 81 towers of 12 bits
  localparam int unsigned JET_COUNT_W     = 5;   // 0 to 30 jets a crossing
  localparam int unsigned JET_HALF        = 4;   // window of 9 by 9 towers
  localparam int unsigned JET_STRIP_NEAR  = 5;   // donut strips at 5 to 7 towers
  localparam int unsigned JET_STRIP_FAR   = 7;

  // PILEUP ESTIMATE
  localparam int unsigned PU_COUNT_W      = 10;  // towers over threshold, 0 to 768
  localparam int unsigned PU_LANE_COUNT_W = 5;   // one lane's towers, 0 to 16
  localparam int unsigned PU_EDGES        = 7;
  localparam int unsigned PU_BINS         = PU_EDGES + 1;
  localparam int unsigned PU_BIN_W        = 3;
  localparam int unsigned PU_OFFSET_W     = 8;   // calibrated counts

  // OUTPUT LANES
  localparam int unsigned OUT_LANES   = 3;   // lanes 0 and 1 objects and sums, lane 2 jets
  localparam int unsigned JET_LANE    = 2;

  // MONITORING SLOTS
  localparam int unsigned MON_IN_SLOTS   = 8;
  localparam int unsigned MON_OUT_SLOTS  = OUT_LANES;
  localparam int unsigned MON_SLOTS      = MON_IN_SLOTS + MON_OUT_SLOTS;
  localparam int unsigned MON_CROSSINGS  = 128;
  localparam int unsigned MON_DEPTH      = MON_CROSSINGS * FRAME_WORDS;
  localparam int unsigned MON_WORD_W     = LANE_W + 2;  // valid, sof, data

  // FAST COMMANDS
  typedef enum logic [1:0] {
    FC_NONE        = 2'd0,
    FC_ORBIT       = 2'd1,
    FC_RESYNC      = 2'd2,
    FC_TEST_ENABLE = 2'd3
  } mzg_fc_code_e;

  // RECEIVER CLASSES, one-hot order used by counters and pulses
  typedef enum logic [2:0] {
    CLASS_LOST      = 3'd0,
    CLASS_SLIPPED   = 3'd1,
    CLASS_STALE     = 3'd2,
    CLASS_REPEATED  = 3'd3,
    CLASS_CORRUPTED = 3'd4
  } mzg_class_e;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_trees;
    int unsigned tree_depth;
    int unsigned leaf_w;
    int unsigned seeds_per_quad;
    int unsigned rx_stages;       // last word in to verdict out of the receiver
    int unsigned align_stages;    // verdict to registered release
    int unsigned calib_stages;
    int unsigned cluster_stages;  // calibrated word 8 to cluster event
    int unsigned feature_stages;  // seed slot in to candidate out
    int unsigned tree_stages;     // candidate in to score and working points out
    int unsigned sorter_stages;   // last slot in to sorted list out
    int unsigned sums_stages;     // cluster event to sums ready, before balancing
    int unsigned framer_stages;   // sorted list in to word 0 on the lanes
    int unsigned jet_stages;      // cluster event to jet list, before balancing
    int unsigned pileup_stages;   // released word 8 to the crossing's ring offsets
    int unsigned subtract_stages; // gated snapshot to corrected snapshot
  } mzg_cfg_t;

  localparam mzg_cfg_t MZG_CFG_DEFAULT = '{
    num_trees:      32,
    tree_depth:     5,
    leaf_w:         12,
    seeds_per_quad: 9,
    rx_stages:      3,
    align_stages:   1,
    calib_stages:   3,
    cluster_stages: 6,
    feature_stages: 16,
    tree_stages:    8,
    sorter_stages:  3,
    sums_stages:    26,
    framer_stages:  2,
    jet_stages:     24,
    pileup_stages:  2,
    subtract_stages: 1
  };

  // LATENCY ARITHMETIC
  // Release offset of word j: phase ALIGN_DEPTH + j + R of its crossing.
  function automatic int unsigned release_offset(mzg_cfg_t cfg);
    return cfg.rx_stages + cfg.align_stages;
  endfunction

  // Cycles from the last input word of a crossing to the cluster event. The pileup
  // subtraction sits between the gate and the seed search.
  function automatic int unsigned cluster_event_delay(mzg_cfg_t cfg);
    return release_offset(cfg) + cfg.calib_stages + cfg.subtract_stages + cfg.cluster_stages;
  endfunction

  // Cycles from the cluster event to the sorted list.
  function automatic int unsigned sort_ready_delay(mzg_cfg_t cfg);
    return (cfg.seeds_per_quad - 1) + cfg.feature_stages + cfg.tree_stages + cfg.sorter_stages;
  endfunction

  // Fixed latency L, last input word to word 0 of the output lanes.
  function automatic int unsigned latency(mzg_cfg_t cfg);
    return cluster_event_delay(cfg) + sort_ready_delay(cfg) + cfg.framer_stages;
  endfunction

  // Output anchor D, phase 0 of a crossing to its output word 0.
  function automatic int unsigned anchor(mzg_cfg_t cfg, int unsigned align_depth);
    return align_depth + (FRAME_WORDS - 1) + latency(cfg);
  endfunction

  // Balancing delay for the energy sums so they meet the sorted list.
  function automatic int unsigned sums_balance(mzg_cfg_t cfg);
    return sort_ready_delay(cfg) - cfg.sums_stages;
  endfunction

  // Balancing delay for the jet list so it meets the sorted list.
  function automatic int unsigned jet_balance(mzg_cfg_t cfg);
    return sort_ready_delay(cfg) - cfg.jet_stages;
  endfunction

  // Balancing delay for the pileup estimate, from its ring offsets to the sorted list.
  function automatic int unsigned pileup_balance(mzg_cfg_t cfg);
    return cfg.calib_stages + cfg.subtract_stages + cfg.cluster_stages + sort_ready_delay(cfg)
        - cfg.pileup_stages;
  endfunction

  // Cycles after a swap fires until no crossing in the engines uses the old bank.
  function automatic int unsigned drain_cycles(mzg_cfg_t cfg);
    return (cfg.seeds_per_quad - 1) + cfg.tree_stages + 1;
  endfunction

  function automatic int unsigned num_nodes(mzg_cfg_t cfg);
    return cfg.num_trees * ((1 << cfg.tree_depth) - 1);
  endfunction

  function automatic int unsigned num_leaves(mzg_cfg_t cfg);
    return cfg.num_trees * (1 << cfg.tree_depth);
  endfunction

  // TOWER AND LANE TYPES
  typedef struct packed {
    logic              valid;
    logic              sof;
    logic [LANE_W-1:0] data;
  } mzg_lane_t;

  typedef struct packed {
    logic                valid;
    mzg_fc_code_e        code;
  } mzg_fc_t;

  typedef struct packed {
    logic [QUAL_W-1:0]   quality;
    logic                fine_grain;
    logic [HAD_W-1:0]    had;
    logic [RAW_ET_W-1:0] et;
  } mzg_tower_t;

  typedef struct packed {
    logic [QUAL_W-1:0]   quality;
    logic                fine_grain;
    logic [HAD_W-1:0]    had;
    logic [CAL_ET_W-1:0] et;
  } mzg_ctower_t;

  // Timing seen by every unit
  typedef struct packed {
    logic                   running;     // timing established
    logic                   flush;       // one-cycle pulse at re-timing, clears every valid bit
    logic [PHASE_W-1:0]     phase;
    logic [TAG_W-1:0]       crossing;
    logic                   crossing_start;  // phase 0
    logic [TAG_W-1:0]       orbit_len;   // in force
    logic [WORD_IDX_W-1:0]  align_depth; // in force
    logic                   resync;      // one-cycle pulse, fast command decoded
  } mzg_timing_t;

  // Receiver verdict per lane
  typedef struct packed {
    logic                   valid;       // one-cycle pulse, rx_stages after word 8
    logic                   good;
    logic [NUM_CLASSES-1:0] bad_class;   // one-hot, zero when good
    logic                   orbit_marker;
    logic [PHASE_W-1:0]     sof_phase;
    logic [TAG_W-1:0]       crossing;    // latched at sof
  } mzg_verdict_t;

  // Aligner release stream and calibrated stream
  typedef struct packed {
    logic                                 valid;
    logic [WORD_IDX_W-1:0]                word;
    logic [TAG_W-1:0]                     tag;
    logic [NUM_LANES-1:0][LANE_W-1:0]     data;       // words 0 to 7
    logic [NUM_LANES-1:0]                 lane_good;  // word 8: good, locked and unmasked
    logic                                 unlocked;   // word 8: an unmasked lane is not locked
    logic                                 bad_frame;  // word 8: a locked unmasked lane sent a bad frame
  } mzg_release_t;

  typedef struct packed {
    logic                                           valid;
    logic [WORD_IDX_W-1:0]                          word;
    logic [TAG_W-1:0]                               tag;
    mzg_ctower_t [NUM_QUADS-1:0][ETA_ROWS-1:0]      towers;  // column QUAD_COLS*q + word
    logic [NUM_LANES-1:0]                           lane_good;
    logic                                           unlocked;
    logic                                           bad_frame;
  } mzg_cal_word_t;

  // Cluster event
  typedef struct packed {
    logic                valid;
    logic [ETA_W-1:0]    eta;
    logic [PHI_W-1:0]    phi;
    logic [CAL_ET_W-1:0] et;
  } mzg_seed_t;

  typedef struct packed {
    logic                                                valid;
    logic [TAG_W-1:0]                                    tag;
    mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0]            grid;   // gated
    mzg_seed_t [NUM_QUADS-1:0][MAX_SEEDS-1:0]            seeds;  // rank order
    logic [NUM_QUADS-1:0]                                overflow;
    logic                                                unlocked;
    logic                                                bad_frame;
  } mzg_cluster_t;

  // Candidate, one per feature lane per cycle
  typedef struct packed {
    logic                                     valid;    // a seed is present
    logic                                     active;   // slot belongs to a crossing
    logic [SLOT_W-1:0]                        slot;
    logic [TAG_W-1:0]                         tag;
    logic [ETA_W-1:0]                         eta;
    logic [PHI_W-1:0]                         phi;
    logic [NUM_FEATURES-1:0][FEATURE_W-1:0]   features;
  } mzg_cand_t;

  // Classified candidate
  typedef struct packed {
    logic                       valid;
    logic                       active;
    logic [SLOT_W-1:0]          slot;
    logic [TAG_W-1:0]           tag;
    logic [ETA_W-1:0]           eta;
    logic [PHI_W-1:0]           phi;
    logic [OBJ_ET_W-1:0]        et3;
    logic                                quality;
    logic [NUM_SCORES-1:0][SCORE_W-1:0]  score;    // two's complement each
    logic [NUM_WP-1:0]          wp_pass;
    logic                       bank;
    logic                       bank_invalid;
  } mzg_score_t;

  // Output object and sorted list
  typedef struct packed {
    logic                 valid;
    logic                 quality;
    logic [NUM_WP-1:0]    wp_pass;
    logic [PHI_W-1:0]     phi;
    logic [ETA_W-1:0]     eta;
    logic [OBJ_ET_W-1:0]  et3;
  } mzg_object_t;

  typedef struct packed {
    logic                                 valid;
    logic [TAG_W-1:0]                     tag;
    mzg_object_t [NUM_OBJECTS-1:0]        objects;
    logic [PASS_CNT_W-1:0]                pass_count;
    logic                                 overflow;     // pass count above slots
    logic [SPLIT_W-1:0]                   slots;        // object slots of this list in force
    logic                                 bank;
    logic                                 bank_invalid;
  } mzg_sorted_t;

  // Energy sums with the crossing flags that travel beside them
  typedef struct packed {
    logic                   valid;
    logic [TAG_W-1:0]       tag;
    logic [SUM_W-1:0]       total_et;
    logic [SUM_W-1:0]       ht;
    logic [SUM_W-1:0]       met;
    logic [MET_PHI_W-1:0]   met_phi;
    logic [NUM_QUADS-1:0]   cluster_overflow;
    logic                   unlocked;
    logic                   bad_frame;
  } mzg_sums_t;

  // Jet and jet list of one crossing, as the framer sends them on lane 2
  typedef struct packed {
    logic                valid;
    logic [PHI_W-1:0]    phi;
    logic [ETA_W-1:0]    eta;
    logic [JET_ET_W-1:0] et;
  } mzg_jet_t;

  typedef struct packed {
    logic                          valid;
    logic [TAG_W-1:0]              tag;
    mzg_jet_t [NUM_JETS-1:0]       jets;      // highest first, unused entries zero
    logic [JET_COUNT_W-1:0]        count;     // jets with ET above zero
    logic                          overflow;  // count above NUM_JETS
    logic [SUM_W-1:0]              ht;        // counted jets at or above JET_HT_THR
    logic                          pu_en;     // JET_PU_EN in force
  } mzg_jets_t;

  // Pileup estimate of one crossing and the ring offsets it selects, for the subtraction
  typedef struct packed {
    logic                                   valid;
    logic [TAG_W-1:0]                       tag;
    logic [PU_COUNT_W-1:0]                  count;    // estimate N
    logic [PU_BIN_W-1:0]                    bin;
    logic [ETA_ROWS-1:0][PU_OFFSET_W-1:0]   offsets;  // by eta ring
  } mzg_pileup_t;

  // Estimate and bin as the framer sends them on lane 1
  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [PU_COUNT_W-1:0] count;
    logic [PU_BIN_W-1:0]   bin;
  } mzg_pu_est_t;

  // Played frames into the aligner, one entry per lane, in the cycle the aligner reads the
  // release slot of each word (align_stages before release_o shows it)
  typedef struct packed {
    logic [NUM_LANES-1:0]             active;  // lane's frame of this crossing is played
    logic [NUM_LANES-1:0]             good;    // played verdict, read with word 8
    logic [NUM_LANES-1:0][LANE_W-1:0] data;    // tower word, words 0 to 7
  } mzg_play_t;

  // Internal register bus from the APB register file to unit windows
  typedef struct packed {
    logic        valid;   // held until ready
    logic        write;
    logic [13:0] addr;    // word address inside the window
    logic [31:0] wdata;
  } mzg_rbus_req_t;

  typedef struct packed {
    logic        ready;   // one-cycle pulse ends the access
    logic        err;
    logic [31:0] rdata;
  } mzg_rbus_rsp_t;

  // CRC-16, polynomial 0x1021, MSB first, one 32-bit word a call
  function automatic logic [CRC16_W-1:0] crc16_word(logic [CRC16_W-1:0] crc, logic [31:0] word);
    logic [CRC16_W-1:0] c;
    c = crc;
    for (int i = 31; i >= 0; i--) begin
      c = (c[15] ^ word[i]) ? {c[14:0], 1'b0} ^ 16'h1021 : {c[14:0], 1'b0};
    end
    return c;
  endfunction

  function automatic logic [CRC16_W-1:0] crc16_half(logic [CRC16_W-1:0] crc, logic [15:0] half);
    logic [CRC16_W-1:0] c;
    c = crc;
    for (int i = 15; i >= 0; i--) begin
      c = (c[15] ^ half[i]) ? {c[14:0], 1'b0} ^ 16'h1021 : {c[14:0], 1'b0};
    end
    return c;
  endfunction

  // Frame CRC starts from the crossing number behind the all-ones preset
  function automatic logic [CRC16_W-1:0] crc16_seed(logic [TAG_W-1:0] crossing);
    return crc16_half(16'hFFFF, {4'b0, crossing});
  endfunction

endpackage
