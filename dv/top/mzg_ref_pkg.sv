package mzg_ref_pkg;

  // GEOMETRY AND MODEL SIZE
  localparam int REF_LANES       = 48;
  localparam int REF_ETA         = 24;
  localparam int REF_PHI         = 32;
  localparam int REF_QUADS       = 4;
  localparam int REF_SEEDS       = 9;
  localparam int REF_CANDS       = REF_QUADS * REF_SEEDS;
  localparam int REF_OBJECTS     = 12;
  localparam int REF_TREES       = 32;
  localparam int REF_NODES       = 992;
  localparam int REF_LEAVES      = 1024;
  localparam int REF_WPS         = 4;
  localparam int REF_ENSEMBLES   = 2;
  localparam int REF_IMAGE_WORDS = REF_NODES + REF_WPS + REF_LEAVES;
  localparam int REF_OUT_LANES   = 3;
  localparam int REF_JET_LANE    = 2;
  localparam int REF_JETS_SENT   = 7;
  localparam int REF_JET_SEEDS   = 30;   // seeds at least five rows or columns apart
  localparam int REF_JET_HALF    = 4;    // 9 by 9 window
  localparam int REF_STRIP_NEAR  = 5;    // donut strips 5 to 7 towers out
  localparam int REF_STRIP_FAR   = 7;
  localparam int REF_PU_EDGES    = 7;
  localparam int REF_PU_BINS     = REF_PU_EDGES + 1;
  localparam int REF_SATURATED   = 4095;  // calibrated ET of a saturated tower

  // RANDOM NUMBERS
  // A private generator keeps stimulus identical in every simulator for one seed.
  class mzg_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // uniform in 0..n-1
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next() % n;
    endfunction

    // true with probability num/den
    function bit chance(int unsigned num, int unsigned den);
      return below(den) < num;
    endfunction
  endclass

  // ROUNDING HELPERS
  // Round x / 2^s to nearest, ties to even, for x >= 0.
  function automatic longint rne_shift(longint x, int s);
    longint q;
    longint r;
    longint half;
    if (s <= 0) return x <<< (-s);
    q    = x >>> s;
    r    = x - (q <<< s);
    half = longint'(1) <<< (s - 1);
    if (r > half || (r == half && q[0])) q++;
    return q;
  endfunction

  // Signed version: round the magnitude, keep the sign.
  function automatic longint rne_shift_signed(longint x, int s);
    if (x < 0) return -rne_shift(-x, s);
    return rne_shift(x, s);
  endfunction

  // Round num / den to nearest, ties to even, for num >= 0 and den > 0.
  function automatic longint rne_div(longint num, longint den);
    longint q;
    longint r;
    q = num / den;
    r = num - q * den;
    if (2 * r > den || (2 * r == den && q[0])) q++;
    return q;
  endfunction

  function automatic longint sat16(longint x);
    return (x > 65535) ? 65535 : x;
  endfunction

  // CHECK CODES
  function automatic bit [15:0] crc16_bits(bit [15:0] crc, bit [31:0] value, int width);  /*verilator no_inline_task*/
    bit [15:0] c;
    bit        feedback;
    c = crc;
    for (int i = width - 1; i >= 0; i--) begin
      feedback = c[15] ^ value[i];
      c = {c[14:0], 1'b0};
      if (feedback) c ^= 16'h1021;
    end
    return c;
  endfunction

  // CRC-16 of a nine-word frame checked as crossing n
  function automatic bit [15:0] frame_crc(int n, bit [31:0] words[9]);  /*verilator no_inline_task*/
    bit [15:0] c;
    c = crc16_bits(16'hFFFF, {20'h0, n[11:0]}, 16);
    for (int j = 0; j < 8; j++) c = crc16_bits(c, words[j], 32);
    c = crc16_bits(c, {16'h0, words[8][15:0]}, 16);
    return c;
  endfunction

  // zlib CRC-32 over 32-bit words taken as little-endian bytes
  function automatic bit [31:0] crc32_words(bit [31:0] words[REF_IMAGE_WORDS]);
    bit [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int w = 0; w < REF_IMAGE_WORDS; w++) begin
      for (int b = 0; b < 4; b++) begin
        c ^= {24'h0, words[w][8*b+:8]};
        for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  // RECIPROCAL RATIO
  function automatic longint recip_seed(int i);
    return rne_div(longint'(1) <<< 30, 1024 + i);
  endfunction

  function automatic longint ratio_q(longint num, longint den, int frac);
    int     k;
    longint m;
    longint a;
    longint r;
    longint y0;
    longint p;
    longint c;
    longint y1;
    k = 0;
    while ((longint'(1) <<< (k + 1)) <= den) k++;
    m = den <<< (23 - k);
    a = m >>> 13;
    r = m & 13'h1FFF;
    if (r > 4096 || (r == 4096 && a[0])) a++;
    y0 = recip_seed(int'(a - 1024));
    p  = (m * y0) >>> 23;
    c  = (longint'(1) <<< 21) - p;
    y1 = (y0 * c) >>> 20;
    return rne_shift(num * y1, k + 20 - frac);
  endfunction

  // MODEL BANK
  class mzg_ref_bank;
    bit [20:0] node[REF_NODES];    // bit 20 is the class bit of a root node
    bit [17:0] wp[REF_WPS];        // bit 17 is the score select
    bit [11:0] leaf[REF_LEAVES];

    function void copy_from(mzg_ref_bank other);
      node = other.node;
      wp   = other.wp;
      leaf = other.leaf;
    endfunction

    function void image(output bit [31:0] words[REF_IMAGE_WORDS]);
      for (int i = 0; i < REF_NODES; i++) words[i] = 32'(node[i]);
      for (int k = 0; k < REF_WPS; k++) words[REF_NODES + k] = 32'(wp[k]);
      for (int i = 0; i < REF_LEAVES; i++) words[REF_NODES + REF_WPS + i] = 32'(leaf[i]);
    endfunction

    function bit [31:0] crc32();
      bit [31:0] words[REF_IMAGE_WORDS];
      image(words);
      return crc32_words(words);
    endfunction

    // Scores of one feature vector: score 0 sums the trees of class 0, score 1 those of class 1
    function void scores(bit [15:0] features[16], output int total[2]);
      int n;
      int leaf_index;
      bit decision;
      total[0] = 0;
      total[1] = 0;
      for (int t = 0; t < REF_TREES; t++) begin
        n = 0;
        leaf_index = 0;
        for (int level = 0; level < 5; level++) begin
          decision   = features[node[t*31+n][19:16]] > node[t*31+n][15:0];
          leaf_index = (leaf_index << 1) | int'(decision);
          n          = decision ? 2 * n + 2 : 2 * n + 1;
        end
        total[node[t*31][20]] += int'($signed(leaf[t*32+leaf_index]));
      end
    endfunction

    // Working point k on a pair of scores
    function bit passes(int k, int total[2]);
      return total[wp[k][17]] >= int'($signed(wp[k][16:0]));
    endfunction

    // Register value of model word i of the bank image, as a write leaves it
    function bit [31:0] word_value(int i, bit [31:0] data);
      if (i < REF_NODES) return (i % 31 == 0) ? {11'h0, data[20:0]} : {12'h0, data[19:0]};
      if (i < REF_NODES + REF_WPS) return {14'h0, data[17:0]};
      return {20'h0, data[11:0]};
    endfunction
  endclass

  // DATAPATH REGISTERS
  class mzg_ref_regs;
    bit [11:0] factor[REF_ETA][16];
    bit [9:0]  bin_edge[15];
    bit [11:0] seed_thr;
    bit [11:0] noise_thr;
    bit [11:0] ht_thr;
    bit [1:0]  wp_sel;
    bit [3:0]  wp_mask1;
    bit [3:0]  split;
    bit [11:0] jet_seed_thr;
    bit        jet_pu_en;
    bit [15:0] jet_ht_thr;
    bit [9:0]  pu_tower_thr;
    bit [23:0] pu_ring_mask;
    bit [9:0]  pu_edge[REF_PU_EDGES];
    bit [7:0]  pu_offset[REF_ETA][REF_PU_BINS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int r = 0; r < REF_ETA; r++)
        for (int b = 0; b < 16; b++) factor[r][b] = 12'd512;
      for (int i = 0; i < 15; i++) bin_edge[i] = 10'(64 * (i + 1));
      seed_thr  = 12'd1;
      noise_thr = 12'd0;
      ht_thr    = 12'd0;
      wp_sel    = 2'd0;
      wp_mask1  = 4'd0;
      split     = 4'd0;
      jet_seed_thr = 12'd1;
      jet_pu_en    = 1'b0;
      jet_ht_thr   = 16'd0;
      pu_tower_thr = 10'd1;
      pu_ring_mask = 24'hFF_FFFF;
      for (int i = 0; i < REF_PU_EDGES; i++) pu_edge[i] = 10'(96 * (i + 1));
      for (int r = 0; r < REF_ETA; r++)
        for (int b = 0; b < REF_PU_BINS; b++) pu_offset[r][b] = 8'd0;
    endfunction

    function void copy_from(mzg_ref_regs other);
      factor    = other.factor;
      bin_edge  = other.bin_edge;
      seed_thr  = other.seed_thr;
      noise_thr = other.noise_thr;
      ht_thr    = other.ht_thr;
      wp_sel    = other.wp_sel;
      wp_mask1  = other.wp_mask1;
      split     = other.split;
      jet_seed_thr = other.jet_seed_thr;
      jet_pu_en    = other.jet_pu_en;
      jet_ht_thr   = other.jet_ht_thr;
      pu_tower_thr = other.pu_tower_thr;
      pu_ring_mask = other.pu_ring_mask;
      pu_edge      = other.pu_edge;
      pu_offset    = other.pu_offset;
    endfunction
  endclass

  // Calibrated ET of one raw tower on eta ring r
  function automatic int calibrate(mzg_ref_regs regs, int r, bit [9:0] et);  /*verilator no_inline_task*/
    int bin;
    longint value;
    if (et == 10'd1023) return 4095;
    bin = 0;
    for (int i = 0; i < 15; i++) if (regs.bin_edge[i] <= et) bin++;
    value = rne_shift(longint'(et) * longint'(regs.factor[r][bin]), 9);
    return (value > 4095) ? 4095 : int'(value);
  endfunction

  // PILEUP ESTIMATE
  // Towers with raw ET at or above PU_TOWER_THR on the rings of PU_RING_MASK, over the lanes
  // the gate keeps
  function automatic int pileup_count(mzg_ref_regs regs, bit [31:0] lane_words[REF_LANES][8],
                                      bit lane_good[REF_LANES]);  /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int l = 0; l < REF_LANES; l++) begin
      if (!lane_good[l]) continue;
      for (int j = 0; j < 8; j++) begin
        for (int half = 0; half < 2; half++) begin
          bit [15:0] raw;
          raw = lane_words[l][j][16*half+:16];
          if (regs.pu_ring_mask[2 * (l % 12) + half] && raw[9:0] >= regs.pu_tower_thr) count++;
        end
      end
    end
    return count;
  endfunction

  // Edges at or below the estimate, in any order
  function automatic int pileup_bin(mzg_ref_regs regs, int count);
    int bin;
    bin = 0;
    for (int i = 0; i < REF_PU_EDGES; i++) if (int'(regs.pu_edge[i]) <= count) bin++;
    return bin;
  endfunction

  // Corrected ET of one calibrated, gated tower: a saturated tower stays saturated
  function automatic int pileup_correct(int e, int offset);
    if (e == REF_SATURATED) return REF_SATURATED;
    return (e > offset) ? e - offset : 0;
  endfunction

  // CROSSING INPUT AND RESULT
  class mzg_ref_crossing;
    // input
    int        tag;
    bit [31:0] lane_words[REF_LANES][8];
    bit        lane_good[REF_LANES];
    bit        lane_bad[REF_LANES];
    bit        unlocked;
    bit        bad_frame;
    bit        tag_error;
    bit        jet_tag_error;
    int        bank_index[REF_ENSEMBLES];
    bit        bank_valid[REF_ENSEMBLES];

    // pileup estimate and bin
    int        pu_count;
    int        pu_bin;

    // gated grid before the pileup correction, then the corrected grid every later step reads
    int        et_gated[REF_ETA][REF_PHI];
    int        et[REF_ETA][REF_PHI];
    int        had[REF_ETA][REF_PHI];
    bit        fine[REF_ETA][REF_PHI];
    int        qual[REF_ETA][REF_PHI];

    // seeds in rank order per quadrant
    int        seed_count[REF_QUADS];
    int        seed_eta[REF_QUADS][REF_SEEDS];
    int        seed_phi[REF_QUADS][REF_SEEDS];
    bit        overflow[REF_QUADS];

    // candidates, index q*9+n
    bit        cand_valid[REF_CANDS];
    bit [15:0] features[REF_CANDS][16];
    int        score[REF_ENSEMBLES][REF_CANDS][2];
    bit [3:0]  wp_pass[REF_ENSEMBLES][REF_CANDS];

    // lists, objects and sums
    bit [31:0] list_word[REF_ENSEMBLES][REF_OBJECTS];
    int        list_count[REF_ENSEMBLES];
    bit        list_overflow[REF_ENSEMBLES];
    int        split;
    bit [31:0] object_word[REF_OBJECTS];
    int        total_et;
    int        ht;
    int        met;
    int        met_phi;
    longint    column_sum[REF_PHI];

    // jet seeds in raster order, then the counted jets in rank order
    int        jet_seeds;
    int        jet_seed_eta[REF_JET_SEEDS];
    int        jet_seed_phi[REF_JET_SEEDS];
    longint    jet_raw[REF_JET_SEEDS];
    longint    jet_strip[REF_JET_SEEDS][4];   // upper, lower, right, left
    longint    jet_pileup[REF_JET_SEEDS];
    int        jet_value[REF_JET_SEEDS];
    int        jet_count;
    int        jet_rank[REF_JET_SEEDS];       // seed of each counted jet, largest first
    bit        jet_overflow;
    bit        jet_pu_en;
    int        jet_ht;
    bit [31:0] jet_word[REF_JETS_SENT];

    // output frames
    bit [31:0] out[REF_OUT_LANES][9];

    function void clear_input();
      for (int l = 0; l < REF_LANES; l++) begin
        lane_good[l] = 1'b0;
        lane_bad[l]  = 1'b0;
        for (int j = 0; j < 8; j++) lane_words[l][j] = '0;
      end
      unlocked   = 1'b0;
      bad_frame  = 1'b0;
      tag_error  = 1'b0;
      jet_tag_error = 1'b0;
      bank_index = '{0, 0};
      bank_valid = '{1'b0, 1'b0};
    endfunction

    function void copy_input_from(mzg_ref_crossing other);
      tag        = other.tag;
      lane_words = other.lane_words;
      lane_good  = other.lane_good;
      lane_bad   = other.lane_bad;
      unlocked   = other.unlocked;
      bad_frame  = other.bad_frame;
      tag_error  = other.tag_error;
      jet_tag_error = other.jet_tag_error;
      bank_index = other.bank_index;
      bank_valid = other.bank_valid;
    endfunction

    function int e_at(int eta, int phi);
      if (eta < 0 || eta >= REF_ETA) return 0;
      return et[eta][(phi + REF_PHI) % REF_PHI];
    endfunction

    function int h_at(int eta, int phi);
      if (eta < 0 || eta >= REF_ETA) return 0;
      return had[eta][(phi + REF_PHI) % REF_PHI];
    endfunction

    function bit fg_at(int eta, int phi);
      if (eta < 0 || eta >= REF_ETA) return 0;
      return fine[eta][(phi + REF_PHI) % REF_PHI];
    endfunction

    function int q_at(int eta, int phi);
      if (eta < 0 || eta >= REF_ETA) return 0;
      return qual[eta][(phi + REF_PHI) % REF_PHI];
    endfunction

    // CALIBRATION, GATE AND PILEUP CORRECTION
    function void build_grid(mzg_ref_regs regs);
      int lane;
      bit [15:0] raw;
      for (int q = 0; q < REF_QUADS; q++) begin  /*verilator unroll_disable*/
        for (int p = 0; p < 12; p++) begin
          lane = 12 * q + p;
          for (int j = 0; j < 8; j++) begin
            for (int half = 0; half < 2; half++) begin
              int eta;
              int phi;
              eta = 2 * p + half;
              phi = 8 * q + j;
              raw = lane_words[lane][j][16*half+:16];
              if (lane_good[lane]) begin
                et[eta][phi]   = calibrate(regs, eta, raw[9:0]);
                had[eta][phi]  = int'(raw[12:10]);
                fine[eta][phi] = raw[13];
                qual[eta][phi] = int'(raw[15:14]);
              end else begin
                et[eta][phi]   = 0;
                had[eta][phi]  = 0;
                fine[eta][phi] = 1'b0;
                qual[eta][phi] = 3;
              end
            end
          end
        end
      end
      correct_pileup(regs);
    endfunction

    function void correct_pileup(mzg_ref_regs regs);
      pu_count = pileup_count(regs, lane_words, lane_good);
      pu_bin   = pileup_bin(regs, pu_count);
      et_gated = et;
      for (int eta = 0; eta < REF_ETA; eta++)
        for (int phi = 0; phi < REF_PHI; phi++)
          et[eta][phi] = pileup_correct(et_gated[eta][phi], int'(regs.pu_offset[eta][pu_bin]));
    endfunction

    // SEEDS
    function bit is_seed(int eta, int phi, int thr);
      int e;
      e = e_at(eta, phi);
      if (e < ((thr < 1) ? 1 : thr)) return 0;
      if (!(e > e_at(eta + 1, phi - 1) && e > e_at(eta + 1, phi) && e > e_at(eta + 1, phi + 1)
            && e > e_at(eta, phi + 1))) return 0;
      if (!(e >= e_at(eta - 1, phi - 1) && e >= e_at(eta - 1, phi) && e >= e_at(eta - 1, phi + 1)
            && e >= e_at(eta, phi - 1))) return 0;
      return 1;
    endfunction

    function void find_seeds(mzg_ref_regs regs);
      int count;
      int list_eta[REF_ETA*8];
      int list_phi[REF_ETA*8];
      for (int q = 0; q < REF_QUADS; q++) begin
        count = 0;
        for (int eta = 0; eta < REF_ETA; eta++) begin
          for (int phi = 8 * q; phi < 8 * q + 8; phi++) begin
            if (is_seed(eta, phi, int'(regs.seed_thr))) begin
              list_eta[count] = eta;
              list_phi[count] = phi;
              count++;
            end
          end
        end
        // selection sort by E descending, ties to lower eta*32+phi
        for (int a = 0; a < count; a++) begin
          int best;
          best = a;
          for (int b = a + 1; b < count; b++) begin
            int eb;
            int ebest;
            eb    = et[list_eta[b]][list_phi[b]];
            ebest = et[list_eta[best]][list_phi[best]];
            if (eb > ebest || (eb == ebest &&
                list_eta[b] * 32 + list_phi[b] < list_eta[best] * 32 + list_phi[best])) best = b;
          end
          if (best != a) begin
            int swap_eta;
            int swap_phi;
            swap_eta = list_eta[a];
            swap_phi = list_phi[a];
            list_eta[a] = list_eta[best];
            list_phi[a] = list_phi[best];
            list_eta[best] = swap_eta;
            list_phi[best] = swap_phi;
          end
        end
        seed_count[q] = (count > REF_SEEDS) ? REF_SEEDS : count;
        overflow[q]   = count > REF_SEEDS;
        for (int n = 0; n < REF_SEEDS; n++) begin
          seed_eta[q][n] = (n < count) ? list_eta[n] : 0;
          seed_phi[q][n] = (n < count) ? list_phi[n] : 0;
        end
      end
    endfunction

    // FEATURES
    function void candidate_features(int eta, int phi, output bit [15:0] f[16]);
      longint e3;
      longint e5;
      longint h3;
      longint h5;
      longint s1_eta;
      longint s2_eta;
      longint s1_phi;
      longint s2_phi;
      longint e0;
      longint best2;
      int fg_count;
      int q_count;
      longint m1;
      longint m2;
      longint moment;
      e3 = 0; e5 = 0; h3 = 0; h5 = 0;
      s1_eta = 0; s2_eta = 0; s1_phi = 0; s2_phi = 0;
      fg_count = 0; q_count = 0;
      for (int de = -2; de <= 2; de++) begin
        for (int dp = -2; dp <= 2; dp++) begin
          longint e;
          longint h;
          e = e_at(eta + de, phi + dp);
          h = h_at(eta + de, phi + dp);
          e5 += e;
          h5 += e * h;
          s1_eta += e * de;
          s2_eta += e * de * de;
          s1_phi += e * dp;
          s2_phi += e * dp * dp;
          if (q_at(eta + de, phi + dp) != 0) q_count++;
          if (de >= -1 && de <= 1 && dp >= -1 && dp <= 1) begin
            e3 += e;
            h3 += e * h;
            if (fg_at(eta + de, phi + dp)) fg_count++;
          end
        end
      end
      e0 = e_at(eta, phi);
      f[0] = 16'(e0);
      f[1] = 16'(sat16(e3));
      f[2] = 16'(sat16(e5));
      f[3] = 16'(sat16(h3));
      f[4] = 16'(sat16(h5));
      f[5] = 16'(sat16(ratio_q(e5 - e3, e3, 8)));
      f[6] = 16'(ratio_q(h3, 8 * e3, 15));
      f[7] = 16'(ratio_q(h5, 8 * e5, 15));
      m1 = (s1_eta < 0) ? -ratio_q(-s1_eta, e5, 13) : ratio_q(s1_eta, e5, 13);
      m2 = ratio_q(s2_eta, e5, 13);
      moment = m2 - rne_shift(m1 * m1, 13);
      f[8] = 16'(sat16((moment < 0) ? 0 : moment));
      m1 = (s1_phi < 0) ? -ratio_q(-s1_phi, e5, 13) : ratio_q(s1_phi, e5, 13);
      m2 = ratio_q(s2_phi, e5, 13);
      moment = m2 - rne_shift(m1 * m1, 13);
      f[9] = 16'(sat16((moment < 0) ? 0 : moment));
      f[10] = 16'(ratio_q(e3, e5, 15));
      f[11] = 16'(ratio_q(e0, e3, 15));
      best2 = 0;
      for (int de = -1; de <= 0; de++) begin
        for (int dp = -1; dp <= 0; dp++) begin
          longint block;
          block = e_at(eta + de, phi + dp) + e_at(eta + de + 1, phi + dp)
                + e_at(eta + de, phi + dp + 1) + e_at(eta + de + 1, phi + dp + 1);
          if (block > best2) best2 = block;
        end
      end
      f[12] = 16'(best2);
      f[13] = 16'((eta < 12) ? 11 - eta : eta - 12);
      f[14] = 16'(fg_count);
      f[15] = 16'(q_count);
    endfunction

    // ENERGY SUMS
    function void energy_sums(mzg_ref_regs regs);
      longint total;
      longint ht_sum;
      longint ex;
      longint ey;
      longint x0;
      longint y0;
      longint x;
      longint y;
      longint x_old;
      int     z;
      total = 0;
      ht_sum = 0;
      for (int c = 0; c < REF_PHI; c++) column_sum[c] = 0;
      for (int eta = 0; eta < REF_ETA; eta++) begin
        for (int phi = 0; phi < REF_PHI; phi++) begin
          if (et[eta][phi] >= int'(regs.noise_thr)) begin
            total += et[eta][phi];
            column_sum[phi] += et[eta][phi];
          end
          if (et[eta][phi] >= int'(regs.ht_thr)) ht_sum += et[eta][phi];
        end
      end
      total_et = int'(sat16(total));
      ht       = int'(sat16(ht_sum));
      ex = 0;
      ey = 0;
      for (int c = 0; c < REF_PHI; c++) begin
        ex += column_sum[c] * cos_const(c);
        ey += column_sum[c] * sin_const(c);
      end
      x0 = -rne_shift_signed(ex, 10);
      y0 = -rne_shift_signed(ey, 10);
      if (x0 < 0) begin
        x = -x0;
        y = -y0;
        z = 32768;
      end else begin
        x = x0;
        y = y0;
        z = 0;
      end
      for (int i = 0; i < 16; i++) begin
        x_old = x;
        if (y >= 0) begin
          x = x + (y >>> i);
          y = y - (x_old >>> i);
          z = (z + atan_const(i)) & 16'hFFFF;
        end else begin
          x = x - (y >>> i);
          y = y + (x_old >>> i);
          z = (z - atan_const(i)) & 16'hFFFF;
        end
      end
      met     = int'(sat16(rne_shift(x * 39797, 19)));
      met_phi = ((z + 128) >> 8) & 8'hFF;
    endfunction

    // JETS
    function int tower_index(int eta, int phi);
      return eta * REF_PHI + (phi + REF_PHI) % REF_PHI;
    endfunction

    // The seed's key is the largest of its 9 by 9 window: E above every tower with a lower
    // index and at least every tower with a higher one. Rows outside the grid read as zero.
    function bit is_jet_seed(int eta, int phi, int thr);
      int e;
      int own;
      e = et[eta][phi];
      own = tower_index(eta, phi);
      if (e < ((thr < 1) ? 1 : thr)) return 0;
      for (int de = -REF_JET_HALF; de <= REF_JET_HALF; de++) begin
        for (int dp = -REF_JET_HALF; dp <= REF_JET_HALF; dp++) begin
          int w;
          if (de == 0 && dp == 0) continue;
          if (eta + de < 0 || eta + de >= REF_ETA) continue;
          w = e_at(eta + de, phi + dp);
          if (tower_index(eta + de, phi + dp) < own) begin
            if (!(e > w)) return 0;
          end else begin
            if (!(e >= w)) return 0;
          end
        end
      end
      return 1;
    endfunction

    function longint block_sum(int eta_low, int eta_high, int phi_low, int phi_high);
      longint sum;
      sum = 0;
      for (int r = eta_low; r <= eta_high; r++)
        for (int c = phi_low; c <= phi_high; c++) sum += e_at(r, c);
      return sum;
    endfunction

    // larger J first, ties to the lower seed index
    function bit jet_before(int a, int b);
      if (jet_value[a] != jet_value[b]) return jet_value[a] > jet_value[b];
      return tower_index(jet_seed_eta[a], jet_seed_phi[a]) < tower_index(jet_seed_eta[b], jet_seed_phi[b]);
    endfunction

    function void find_jets(mzg_ref_regs regs);
      longint ht_sum;
      jet_seeds = 0;
      jet_pu_en = regs.jet_pu_en;
      for (int eta = 0; eta < REF_ETA; eta++) begin
        for (int phi = 0; phi < REF_PHI; phi++) begin
          if (is_jet_seed(eta, phi, int'(regs.jet_seed_thr))) begin
            // two seeds are five apart, so more than 30 means the rule above is broken
            if (jet_seeds == REF_JET_SEEDS) $fatal(1, "more than %0d jet seeds in one crossing", REF_JET_SEEDS);
            jet_seed_eta[jet_seeds] = eta;
            jet_seed_phi[jet_seeds] = phi;
            jet_seeds++;
          end
        end
      end

      // raw sum, strips and jet ET
      for (int s = 0; s < jet_seeds; s++) begin
        int eta;
        int phi;
        longint largest;
        eta = jet_seed_eta[s];
        phi = jet_seed_phi[s];
        jet_raw[s] = block_sum(eta - REF_JET_HALF, eta + REF_JET_HALF, phi - REF_JET_HALF, phi + REF_JET_HALF);
        jet_strip[s][0] = block_sum(eta + REF_STRIP_NEAR, eta + REF_STRIP_FAR, phi - REF_JET_HALF, phi + REF_JET_HALF);
        jet_strip[s][1] = block_sum(eta - REF_STRIP_FAR, eta - REF_STRIP_NEAR, phi - REF_JET_HALF, phi + REF_JET_HALF);
        jet_strip[s][2] = block_sum(eta - REF_JET_HALF, eta + REF_JET_HALF, phi + REF_STRIP_NEAR, phi + REF_STRIP_FAR);
        jet_strip[s][3] = block_sum(eta - REF_JET_HALF, eta + REF_JET_HALF, phi - REF_STRIP_FAR, phi - REF_STRIP_NEAR);
        largest = 0;
        jet_pileup[s] = 0;
        for (int k = 0; k < 4; k++) begin
          jet_pileup[s] += jet_strip[s][k];
          if (jet_strip[s][k] > largest) largest = jet_strip[s][k];
        end
        jet_pileup[s] -= largest;
        if (regs.jet_pu_en)
          jet_value[s] = int'(sat16((jet_raw[s] > jet_pileup[s]) ? jet_raw[s] - jet_pileup[s] : 0));
        else
          jet_value[s] = int'(sat16(jet_raw[s]));
      end

      // counted jets in rank order
      jet_count = 0;
      for (int s = 0; s < jet_seeds; s++) begin
        if (jet_value[s] > 0) begin
          jet_rank[jet_count] = s;
          jet_count++;
        end
      end
      for (int a = 0; a < jet_count; a++) begin
        int best;
        best = a;
        for (int b = a + 1; b < jet_count; b++) if (jet_before(jet_rank[b], jet_rank[best])) best = b;
        if (best != a) begin
          int keep;
          keep = jet_rank[a];
          jet_rank[a] = jet_rank[best];
          jet_rank[best] = keep;
        end
      end
      jet_overflow = jet_count > REF_JETS_SENT;

      ht_sum = 0;
      for (int n = 0; n < jet_count; n++)
        if (jet_value[jet_rank[n]] >= int'(regs.jet_ht_thr)) ht_sum += jet_value[jet_rank[n]];
      jet_ht = int'(sat16(ht_sum));

      for (int n = 0; n < REF_JETS_SENT; n++) begin
        if (n < jet_count) begin
          int s;
          s = jet_rank[n];
          jet_word[n] = {1'b1, 5'h0, 5'(jet_seed_phi[s]), 5'(jet_seed_eta[s]), 16'(jet_value[s])};
        end else begin
          jet_word[n] = '0;
        end
      end
    endfunction

    // CLASSIFY AND SORT
    function void classify(mzg_ref_bank banks[REF_ENSEMBLES], mzg_ref_regs regs);
      int total[2];
      for (int q = 0; q < REF_QUADS; q++) begin
        for (int n = 0; n < REF_SEEDS; n++) begin
          int c;
          bit [15:0] f[16];
          c = q * REF_SEEDS + n;
          cand_valid[c] = n < seed_count[q];
          if (cand_valid[c]) candidate_features(seed_eta[q][n], seed_phi[q][n], f);
          else for (int i = 0; i < 16; i++) f[i] = '0;
          features[c] = f;
          for (int e = 0; e < REF_ENSEMBLES; e++) begin
            total = '{0, 0};
            // an invalid bank passes nothing, so its scores are left at zero
            if (cand_valid[c] && bank_valid[e]) banks[e].scores(f, total);
            score[e][c] = total;
            for (int k = 0; k < REF_WPS; k++)
              wp_pass[e][c][k] = cand_valid[c] && bank_valid[e] && banks[e].passes(k, total);
          end
        end
      end

      // list 0 takes WP_SEL of ensemble 0, list 1 any ensemble-1 point in WP_MASK1
      for (int e = 0; e < REF_ENSEMBLES; e++) begin
        int order[REF_CANDS];
        int count;
        count = 0;
        for (int c = 0; c < REF_CANDS; c++) begin
          if (e == 0 ? wp_pass[0][c][regs.wp_sel] : (wp_pass[1][c] & regs.wp_mask1) != 0) begin
            order[count] = c;
            count++;
          end
        end
        for (int a = 0; a < count; a++) begin
          int best;
          best = a;
          for (int b = a + 1; b < count; b++) begin
            if (sort_before(order[b], order[best])) best = b;
          end
          if (best != a) begin
            int keep;
            keep = order[a];
            order[a] = order[best];
            order[best] = keep;
          end
        end
        list_count[e] = count;
        for (int o = 0; o < REF_OBJECTS; o++) begin
          if (o < count) begin
            int c;
            c = order[o];
            list_word[e][o] = {1'b1, features[c][15] != 16'h0, wp_pass[e][c],
                               5'(cand_phi(c)), 5'(cand_eta(c)), features[c][1]};
          end else begin
            list_word[e][o] = '0;
          end
        end
      end

      // objects 0 to 11-S from list 0, the last S from list 1
      split = int'(regs.split);
      list_overflow[0] = list_count[0] > REF_OBJECTS - split;
      list_overflow[1] = list_count[1] > split;
      for (int o = 0; o < REF_OBJECTS; o++)
        object_word[o] = (o < REF_OBJECTS - split) ? list_word[0][o] : list_word[1][o - (REF_OBJECTS - split)];
    endfunction

    function int cand_eta(int c);
      return seed_eta[c / REF_SEEDS][c % REF_SEEDS];
    endfunction

    function int cand_phi(int c);
      return seed_phi[c / REF_SEEDS][c % REF_SEEDS];
    endfunction

    function bit sort_before(int a, int b);
      int pos_a;
      int pos_b;
      pos_a = cand_eta(a) * 32 + cand_phi(a);
      pos_b = cand_eta(b) * 32 + cand_phi(b);
      if (features[a][1] != features[b][1]) return features[a][1] > features[b][1];
      return pos_a < pos_b;
    endfunction

    // OUTPUT FRAMES
    function void build_frames();
      bit [7:0] status;
      status = {4'b0, tag_error, !bank_valid[0], bad_frame, unlocked};
      for (int w = 0; w < 6; w++) begin
        out[0][w] = object_word[w];
        out[1][w] = object_word[w + 6];
      end
      out[0][6] = {16'(ht), 16'(total_et)};
      out[0][7] = {4'h0, 4'(split), 8'(met_phi), 16'(met)};
      out[1][6] = {10'(pu_count), 6'(list_count[0]), 3'h0, 3'(pu_bin), tag_error, !bank_valid[0], 1'(bank_index[0]),
                   list_overflow[0], overflow[3], overflow[2], overflow[1], overflow[0],
                   bad_frame, unlocked};
      // with no split the word stays zero, as in release 1.0
      out[1][7] = '0;
      if (split != 0)
        out[1][7] = {12'h0, 4'(split), 7'h0, !bank_valid[1], 1'(bank_index[1]), list_overflow[1],
                     6'(list_count[1])};
      for (int n = 0; n < REF_JETS_SENT; n++) out[REF_JET_LANE][n] = jet_word[n];
      out[REF_JET_LANE][7] = {9'h0, jet_pu_en, jet_overflow, 5'(jet_count), 16'(jet_ht)};
      for (int lane = 0; lane < REF_OUT_LANES; lane++) begin
        out[lane][8] = {16'h0, 6'(lane), tag == 0, 1'b0, status};
        // a jet tag error marks lane 2 alone
        if (lane == REF_JET_LANE && jet_tag_error) out[lane][8][3] = 1'b1;
        out[lane][8][31:16] = frame_crc(tag, out[lane]);
      end
    endfunction

    function void compute(mzg_ref_regs regs, mzg_ref_bank bank0, mzg_ref_bank bank1);
      mzg_ref_bank banks[REF_ENSEMBLES];
      banks[0] = bank0;
      banks[1] = bank1;
      build_grid(regs);
      find_seeds(regs);
      classify(banks, regs);
      energy_sums(regs);
      find_jets(regs);
      build_frames();
    endfunction

    // Number of candidates with a seed
    function int candidates();
      int n;
      n = 0;
      for (int q = 0; q < REF_QUADS; q++) n += seed_count[q];
      return n;
    endfunction
  endclass

  // TRIGONOMETRIC CONSTANTS
  function automatic longint cos_const(int c);
    real angle;
    angle = (real'(c) + 0.5) * 2.0 * 3.14159265358979323846 / 32.0;
    return longint'($floor(32768.0 * $cos(angle) + 0.5));
  endfunction

  function automatic longint sin_const(int c);
    real angle;
    angle = (real'(c) + 0.5) * 2.0 * 3.14159265358979323846 / 32.0;
    return longint'($floor(32768.0 * $sin(angle) + 0.5));
  endfunction

  function automatic int atan_const(int i);
    real value;
    value = $atan(1.0 / real'(longint'(1) <<< i)) * 65536.0 / (2.0 * 3.14159265358979323846);
    return int'($floor(value + 0.5));
  endfunction

endpackage
