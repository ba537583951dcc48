// Widths, stage counts and records of the jet finder.
package mzg_jet_pkg;

  import mzg_pkg::*;

  // ROW GROUPS AND BUFFER
  localparam int unsigned GROUP_ROWS = 3;
  localparam int unsigned GROUPS = ETA_ROWS / GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned SEQ_W = 2;  // crossing number of a buffer slot
  localparam int unsigned SLOTS = 8;  // groups F+3 down to F-4 behind the stream front
  localparam int unsigned BLOCK_COLS = 4;  // a block of 3 rows by 4 columns holds one seed at most
  localparam int unsigned LANES = PHI_COLS / BLOCK_COLS;
  localparam int unsigned ARRIVALS = 6;  // seeds in three adjacent rows at most
  localparam int unsigned WIDE_ROWS = 2 * JET_STRIP_FAR + GROUP_ROWS;  // rows -7 to 9 of a group
  localparam int unsigned CORE_ROWS = 2 * JET_HALF + GROUP_ROWS;  // rows -4 to 6 of a group
  localparam int unsigned ROW_W = $clog2(GROUP_ROWS);

  // WIDTHS
  localparam int unsigned TOWER_MAX = (1 << CAL_ET_W) - 1;
  localparam int unsigned WINDOW_COLS = 2 * JET_HALF + 1;
  localparam int unsigned STRIP_COLS = JET_STRIP_FAR - JET_STRIP_NEAR + 1;
  localparam int unsigned ROW_SUM_W = $clog2(WINDOW_COLS * TOWER_MAX + 1);  // nine towers
  localparam int unsigned TRIPLE_W = $clog2(STRIP_COLS * TOWER_MAX + 1);  // three towers
  localparam int unsigned STRIP_W = $clog2(STRIP_COLS * WINDOW_COLS * TOWER_MAX + 1);
  localparam int unsigned TOTAL_W = $clog2(4 * STRIP_COLS * WINDOW_COLS * TOWER_MAX + 1);
  localparam int unsigned DIFF_W = JET_RAW_W + 1;  // signed R - P
  localparam int unsigned HT_ACC_W = JET_ET_W + $clog2(30 + 1);  // 30 jets of 65535
  localparam int unsigned HT_PAIR_W = JET_ET_W + 1;  // two jets
  localparam int unsigned HT_PART_W = JET_ET_W + 2;  // four jets
  localparam int unsigned REL_W = 4;  // row inside the eleven rows of a window span
  localparam int unsigned ROW_KEY_W = CAL_ET_W + PHI_W;
  localparam int unsigned SPAN_KEY_W = CAL_ET_W + REL_W + PHI_W;
  localparam int unsigned MAX_JETS = 30;
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);

  // STAGES
  // Cluster event to the batch of group 0 leaving the stream, lane stages, list and sums after
  // the last batch, and the output register.
  localparam int unsigned STREAM_STAGES = 8;
  localparam int unsigned ENERGY_STAGES = 4;
  localparam int unsigned SUM_STAGES = 4;
  localparam int unsigned JET_LOGIC_STAGES = STREAM_STAGES + ENERGY_STAGES + (GROUPS - 1)
      + SUM_STAGES + 1;

  // RECORDS
  // Registers of one crossing, carried with its row groups
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [CAL_ET_W-1:0] seed_thr;
    logic                pu_en;
    logic [SUM_W-1:0]    ht_thr;
  } jet_crossing_t;

  typedef struct packed {
    logic               valid;
    logic [SEQ_W-1:0]   seq;
    logic [GROUP_W-1:0] group;
    jet_crossing_t      crossing;
  } jet_group_t;

  // One tower position after the phi pass
  typedef struct packed {
    logic [ROW_KEY_W-1:0] row_max;  // {E, inverted phi} of the nine-wide window
    logic [ROW_SUM_W-1:0] window;   // nine towers centred on the column
    logic [TRIPLE_W-1:0]  triple;   // the column and the two above it in phi
  } jet_tower_t;

  typedef jet_tower_t [GROUP_ROWS-1:0][PHI_COLS-1:0] jet_towers_t;

  // Sums of a seed column, masked to the seed's crossing
  typedef struct packed {
    logic [WIDE_ROWS-1:0][ROW_SUM_W-1:0] window;  // rows -7 to 9 of the group
    logic [CORE_ROWS-1:0][TRIPLE_W-1:0]  right;   // phi+5 to phi+7, rows -4 to 6
    logic [CORE_ROWS-1:0][TRIPLE_W-1:0]  left;    // phi-7 to phi-5, rows -4 to 6
  } jet_column_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;     // inside the group
    logic [ETA_W-1:0] eta;
    logic [PHI_W-1:0] phi;
    jet_column_t      column;
  } jet_cand_t;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    jet_crossing_t         crossing;
    jet_cand_t [LANES-1:0] cands;
  } jet_batch_t;

  // Jet of one lane, ordered as the ranking key when read as a number
  typedef struct packed {
    logic                valid;
    logic [JET_ET_W-1:0] et;
    logic [ETA_W-1:0]    eta_n;
    logic [PHI_W-1:0]    phi_n;
  } jet_entry_t;

endpackage
