package mzg_tb_pkg;
  import mzg_ref_pkg::*;

  // SCENE STYLES
  typedef enum int {
    SCENE_EMPTY,
    SCENE_NOISE,
    SCENE_CLUSTERS,
    SCENE_FULL,
    SCENE_HOT,
    SCENE_COUNT
  } scene_e;

  // LINK FAULTS
  typedef enum int {
    FAULT_NONE,
    FAULT_BIT_ERROR,
    FAULT_STALE,
    FAULT_SLIP_PLUS,
    FAULT_SLIP_MINUS,
    FAULT_LOSS,
    FAULT_WORD_SLIP,
    FAULT_EARLY_SLIP,
    FAULT_LANE_ID,
    FAULT_SOF_WORD3       // a second sof on word 3 of a frame on time
  } fault_e;

  function automatic bit [15:0] tower(int et, int had, bit fine, int quality);
    return {2'(quality), fine, 3'(had), 10'(et)};
  endfunction

  // CROSSING GENERATOR
  class mzg_scene;
    mzg_rng    rng;
    bit [15:0] grid[REF_ETA][REF_PHI];
    int        count;            // seeds of a SCENE_COUNT crossing

    function new(int unsigned seed);
      rng = new(seed);
    endfunction

    function void clear();
      for (int e = 0; e < REF_ETA; e++)
        for (int p = 0; p < REF_PHI; p++) grid[e][p] = '0;
    endfunction

    function void put(int eta, int phi, int et, int had, bit fine);
      if (eta < 0 || eta >= REF_ETA) return;
      if (et > 1023) et = 1023;
      grid[eta][(phi + REF_PHI) % REF_PHI] = tower(et, had, fine, 0);
    endfunction

    function void noise(int percent, int max_et);
      for (int e = 0; e < REF_ETA; e++) begin
        for (int p = 0; p < REF_PHI; p++) begin
          if (rng.chance(percent, 100)) begin
            grid[e][p] = tower(1 + rng.below(max_et), rng.below(8), rng.chance(1, 20),
                               rng.chance(1, 30) ? 1 + rng.below(2) : 0);
          end
        end
      end
    endfunction

    function void compact(int eta, int phi, int peak);
      int had;
      had = rng.below(8);
      put(eta, phi, peak, had, rng.chance(1, 2));
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++) begin
          if (de != 0 || dp != 0) put(eta + de, phi + dp, peak * (10 + rng.below(30)) / 100,
                                      rng.below(8), rng.chance(1, 6));
        end
      end
    endfunction

    function void wide(int eta, int phi, int peak);
      for (int de = -2; de <= 2; de++) begin
        for (int dp = -2; dp <= 2; dp++) begin
          int ring;
          ring = (de < 0 ? -de : de) > (dp < 0 ? -dp : dp) ? (de < 0 ? -de : de) : (dp < 0 ? -dp : dp);
          put(eta + de, phi + dp, peak * (100 - 30 * ring - rng.below(10)) / 100, rng.below(8),
              rng.chance(1, 8));
        end
      end
    endfunction

    // Up to twelve well separated peaks in every quadrant
    function void full(int per_quad);
      int slots_eta[16];
      int slots_phi[16];
      int used;
      for (int q = 0; q < REF_QUADS; q++) begin
        used = 0;
        for (int i = 0; i < 8; i++) begin
          slots_eta[used] = 1 + 3 * i;
          slots_phi[used] = 8 * q + 1;
          used++;
          slots_eta[used] = 1 + 3 * i;
          slots_phi[used] = 8 * q + 5;
          used++;
        end
        // shuffle
        for (int i = 15; i > 0; i--) begin
          int j;
          int keep;
          j = rng.below(i + 1);
          keep = slots_eta[i];
          slots_eta[i] = slots_eta[j];
          slots_eta[j] = keep;
          keep = slots_phi[i];
          slots_phi[i] = slots_phi[j];
          slots_phi[j] = keep;
        end
        for (int i = 0; i < per_quad && i < 16; i++) begin
          put(slots_eta[i], slots_phi[i], 20 + rng.below(900), rng.below(8), rng.chance(1, 3));
          put(slots_eta[i] + 1, slots_phi[i], rng.below(10), rng.below(8), 0);
        end
      end
    endfunction

    // Exactly n well separated peaks on a quiet grid, spread over the quadrants
    function void counted(int n);
      for (int q = 0; q < REF_QUADS; q++) begin
        int here;
        here = n / REF_QUADS + ((q < n % REF_QUADS) ? 1 : 0);
        if (here > REF_SEEDS) here = REF_SEEDS;
        for (int i = 0; i < here; i++) begin
          int eta;
          int phi;
          eta = 1 + 3 * (i / 2);
          phi = 8 * q + ((i % 2 == 0) ? 1 : 5);
          put(eta, phi, 20 + rng.below(900), rng.below(8), rng.chance(1, 3));
          put(eta + 1, phi, rng.below(10), rng.below(8), 0);
        end
      end
    endfunction

    // Corner cases the requirements name
    function void corners();
      int eta;
      int peak;
      // equal-ET neighbours at a seed
      eta = 2 + rng.below(20);
      peak = 100 + rng.below(300);
      compact(eta, 3, peak);
      put(eta - 1, 3, peak, 2, 0);
      put(eta, 2, peak, 1, 0);
      // straddling a quadrant edge
      compact(2 + rng.below(20), 8 * (1 + rng.below(3)) - (rng.below(2)), 150 + rng.below(500));
      // across the phi wrap
      wide(2 + rng.below(20), 31 + rng.below(2), 200 + rng.below(400));
      // saturated towers inside a 5x5 with h 7
      eta = 1 + rng.below(22);
      put(eta, 20, 1023, 7, 1);
      put(eta + 1, 21, 1023, 7, 0);
      put(eta - 1, 19, 1023, 7, 0);
      // towers at eta 0 and 23
      compact(0, 12, 80 + rng.below(200));
      compact(23, 26, 80 + rng.below(200));
    endfunction

    function void make(scene_e style);
      clear();
      case (style)
        SCENE_EMPTY: ;
        SCENE_NOISE: noise(30, 6);
        SCENE_CLUSTERS: begin
          int count;
          noise(25, 5);
          count = 4 + rng.below(6);
          for (int i = 0; i < count; i++) compact(rng.below(24), rng.below(32), 30 + rng.below(900));
          count = 1 + rng.below(3);
          for (int i = 0; i < count; i++) wide(rng.below(24), rng.below(32), 60 + rng.below(500));
          if (rng.chance(1, 2)) corners();
        end
        SCENE_FULL: begin
          noise(10, 3);
          full(10 + rng.below(3));
        end
        SCENE_HOT: begin
          for (int e = 0; e < REF_ETA; e++)
            for (int p = 0; p < REF_PHI; p++) grid[e][p] = tower(1023, 7, 1, 0);
        end
        SCENE_COUNT: counted(count);
        default: ;
      endcase
    endfunction
  endclass

  // Nine words of lane l for crossing tag n from a grid
  function automatic void lane_frame(int lane, int n, bit [15:0] grid[REF_ETA][REF_PHI],
                                     bit [7:0] fe_status, output bit [31:0] w[9]);  /*verilator no_inline_task*/
    int q;
    int p;
    q = lane / 12;
    p = lane % 12;
    for (int j = 0; j < 8; j++) w[j] = {grid[2*p+1][8*q+j], grid[2*p][8*q+j]};
    w[8] = {16'h0, 6'(lane), n == 0, 1'b0, fe_status};
    w[8][31:16] = frame_crc(n, w);
  endfunction

  // LINK SOURCES
  // Every lane sends crossing k of the system timeline at its own skew, with faults by plan.
  class mzg_link_sources;
    mzg_rng    rng;
    mzg_scene  scene;
    longint    p0;              // system cycle of phase 0 of crossing 0
    int        orbit_len;
    int        skew[REF_LANES];
    scene_e    style;
    int        style_mix;       // 0 fixed style, 1 random mix per crossing
    int        count_plan[$];   // seeds of SCENE_COUNT crossing k, repeating
    bit [15:0] planned[int][REF_ETA][REF_PHI];  // towers of every crossing with this tag

    // faults per lane and absolute crossing
    fault_e    fault[longint][REF_LANES];
    longint    word_slip_at[REF_LANES][$];
    longint    early_slip_at[REF_LANES][$];
    bit        hot_faults;      // faulted frames carry saturated towers

    // caches
    bit [15:0] grids[longint][REF_ETA][REF_PHI];
    longint    frame_abs[REF_LANES];
    bit [31:0] frame_words[REF_LANES][9];
    bit        frame_valid[REF_LANES];
    bit [31:0] last_words[REF_LANES][9];
    int        fault_log[REF_LANES][8];

    function new(int unsigned seed);
      rng = new(seed ^ 32'h5A5A_1234);
      scene = new(seed);
      p0 = 0;
      orbit_len = 40;
      style = SCENE_CLUSTERS;
      style_mix = 1;
      hot_faults = 0;
      for (int l = 0; l < REF_LANES; l++) begin
        skew[l] = 0;
        frame_abs[l] = -1000000;
        frame_valid[l] = 0;
        for (int j = 0; j < 9; j++) last_words[l][j] = '0;
        for (int f = 0; f < 8; f++) fault_log[l][f] = 0;
      end
    endfunction

    function int tag_of(longint k);
      longint m;
      m = k % orbit_len;
      if (m < 0) m += orbit_len;
      return int'(m);
    endfunction

    function longint floor_div(longint a, longint b);
      longint q;
      q = a / b;
      if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
      return q;
    endfunction

    // absolute crossing and phase of a system cycle
    function longint abs_of(longint cycle);
      return floor_div(cycle - p0, 9);
    endfunction

    function int phase_of(longint cycle);
      return int'((cycle - p0) - 9 * abs_of(cycle));
    endfunction

    function int delay_of(int lane, longint k);
      int d;
      d = skew[lane];
      for (int i = 0; i < word_slip_at[lane].size(); i++) if (k >= word_slip_at[lane][i]) d++;
      for (int i = 0; i < early_slip_at[lane].size(); i++) if (k >= early_slip_at[lane][i]) d--;
      return d;
    endfunction

    function void set_fault(int lane, longint k, fault_e f);
      if ($test$plusargs("FAULT_LOG")) $display("fault %s on lane %0d, crossing %0d (tag %0d, phase 0 at cycle %0d)",
                                                f.name(), lane, k, tag_of(k), p0 + 9 * k);
      fault[k][lane] = f;
      if (f == FAULT_WORD_SLIP) word_slip_at[lane].push_back(k);
      if (f == FAULT_EARLY_SLIP) early_slip_at[lane].push_back(k);
    endfunction

    function fault_e fault_at(int lane, longint k);
      if (!fault.exists(k)) return FAULT_NONE;
      return fault[k][lane];
    endfunction

    function void make_grid(longint k);
      scene_e s;
      int     tag;
      if (grids.exists(k)) return;
      s = style;
      if (style_mix) begin
        case (rng.below(10))
          0: s = SCENE_EMPTY;
          1, 2: s = SCENE_NOISE;
          3, 4: s = SCENE_FULL;
          default: s = SCENE_CLUSTERS;
        endcase
      end
      if (count_plan.size() > 0) begin
        longint plan_size;
        int     plan_index;
        int     seeds;
        plan_size = longint'(count_plan.size());
        plan_index = int'(k % plan_size);
        seeds = count_plan[plan_index];
        scene.count = seeds;
      end
      scene.make(s);
      tag = tag_of(k);
      if (planned.exists(tag)) grids[k] = planned[tag];
      else grids[k] = scene.grid;
      // keep the cache short
      if (grids.exists(k - 8)) grids.delete(k - 8);
    endfunction

    function void build_frame(int lane, longint k);
      fault_e    f;
      bit [31:0] w[9];
      int        n;
      bit [15:0] hot[REF_ETA][REF_PHI];
      make_grid(k);
      f = fault_at(lane, k);
      n = tag_of(k);
      frame_valid[lane] = 1;
      case (f)
        FAULT_STALE: begin
          w = last_words[lane];
        end
        FAULT_SLIP_PLUS, FAULT_SLIP_MINUS: begin
          int shifted;
          shifted = tag_of((f == FAULT_SLIP_PLUS) ? k + 1 : k - 1);
          lane_frame(lane, shifted, grids[k], 8'(rng.next()), w);
        end
        default: begin
          if (hot_faults && f != FAULT_NONE && f != FAULT_WORD_SLIP && f != FAULT_EARLY_SLIP) begin  /*verilator unroll_disable*/
            for (int e = 0; e < REF_ETA; e++)
              for (int p = 0; p < REF_PHI; p++) hot[e][p] = tower(1023, 7, 1, 0);
            lane_frame(lane, n, hot, 8'(rng.next()), w);
          end else begin
            lane_frame(lane, n, grids[k], 8'(rng.next()), w);
          end
        end
      endcase
      if (f == FAULT_BIT_ERROR) begin
        int word;
        int bit_index;
        // leave the lane ID alone so the class stays a bit error
        word = rng.below(9);
        bit_index = (word == 8) ? 16 + rng.below(16) : rng.below(32);
        w[word][bit_index] = ~w[word][bit_index];
      end
      if (f == FAULT_LANE_ID) begin
        w[8][15:10] = 6'(lane ^ 1);
        w[8][31:16] = frame_crc(n, w);
      end
      if (f == FAULT_LOSS) frame_valid[lane] = 0;
      frame_words[lane] = w;
      frame_abs[lane] = k;
      last_words[lane] = w;
    endfunction

    // Values of one lane in a system cycle
    function void lane_word(int lane, longint cycle, output bit valid, output bit sof,
                            output bit [31:0] data);
      longint k0;
      valid = 0;
      sof = 0;
      data = '0;
      // where frames overlap after an early slip the newer frame wins
      k0 = floor_div(cycle - p0 - skew[lane], 9);
      for (longint k = k0 + 1; k >= k0 - 2; k--) begin
        longint j;
        j = cycle - p0 - 9 * k - delay_of(lane, k);
        if (j >= 0 && j <= 8) begin
          if (frame_abs[lane] != k) build_frame(lane, k);
          valid = frame_valid[lane];
          sof = (j == 0 || (j == 3 && fault_at(lane, k) == FAULT_SOF_WORD3)) && frame_valid[lane];
          data = frame_words[lane][j];
          return;
        end
      end
    endfunction

    // Restart the system timeline: crossing 0 of a new orbit length begins at new_p0.
    function void restart(longint new_p0, int new_orbit_len);
      p0 = new_p0;
      orbit_len = new_orbit_len;
      grids.delete();
      fault.delete();
      for (int l = 0; l < REF_LANES; l++) begin
        frame_abs[l] = -1000000;
        word_slip_at[l].delete();
        early_slip_at[l].delete();
      end
    endfunction

    // Towers of crossing k as the block should see them on lanes without faults
    function void grid_of(longint k, output bit [15:0] g[REF_ETA][REF_PHI]);
      make_grid(k);
      g = grids[k];
    endfunction
  endclass

  // MODEL GENERATOR
  // Thresholds drawn from the range each feature takes on the generated crossings.
  function automatic int feature_span(int f);
    case (f)
      0, 12: return 1200;
      1, 2: return 3000;
      3, 4: return 2000;
      5: return 4000;
      6, 7, 10, 11: return 32768;
      8, 9: return 12000;
      13: return 12;
      14: return 9;
      15: return 25;
      default: return 1000;
    endcase
  endfunction

  function automatic void random_model(mzg_rng rng, mzg_ref_bank bank, int wp_style);
    for (int t = 0; t < REF_TREES; t++) begin
      for (int n = 0; n < 31; n++) begin
        int f;
        f = rng.below(16);
        bank.node[t*31+n] = {4'(f), 16'(rng.below(feature_span(f)))};
      end
      for (int l = 0; l < 32; l++) bank.leaf[t*32+l] = 12'(int'(rng.below(601)) - 300);
    end
    // exactly-equal threshold corner: feature 13 compared with its own value range
    bank.node[0] = {4'd13, 16'd5};
    case (wp_style)
      0: begin
        bank.wp[0] = 17'h10000;   // -65536, every candidate passes
        bank.wp[1] = 17'(0);
        bank.wp[2] = 17'(400);
        bank.wp[3] = 17'(-400);
      end
      default: begin
        bank.wp[0] = 17'(-200);
        bank.wp[1] = 17'h10000;
        bank.wp[2] = 17'(200);
        bank.wp[3] = 17'(0);
      end
    endcase
  endfunction

  // A random model with random class bits on the root nodes and random score selects, its
  // working points within 400 of zero
  function automatic void random_ensemble_model(mzg_rng rng, mzg_ref_bank bank);
    random_model(rng, bank, 1);
    for (int t = 0; t < REF_TREES; t++) bank.node[t*31][20] = rng.chance(1, 2);
    for (int k = 0; k < REF_WPS; k++) bank.wp[k] = {1'(rng.below(2)), 17'(int'(rng.below(801)) - 400)};
    // at least one class-1 tree and one select of each score
    bank.node[31][20] = 1'b1;
    bank.node[62][20] = 1'b0;
    bank.wp[0][17] = 1'b1;
    bank.wp[3][17] = 1'b0;
  endfunction

  // The same trees with negated leaves and working points 1 - w, so every candidate of a valid
  // bank passes each working point in exactly one of the two banks
  function automatic void complement_model(mzg_ref_bank source, mzg_ref_bank bank);
    bank.node = source.node;
    for (int i = 0; i < REF_LEAVES; i++) bank.leaf[i] = 12'(-int'($signed(source.leaf[i])));
    for (int k = 0; k < REF_WPS; k++)
      bank.wp[k] = {source.wp[k][17], 17'(1 - int'($signed(source.wp[k][16:0])))};
  endfunction

  // Every candidate passes working points 0 and 1 and none passes 2 and 3
  function automatic void pass_all_model(mzg_rng rng, mzg_ref_bank bank);
    random_model(rng, bank, 1);
    bank.wp[0] = {1'b0, 17'h10000};
    bank.wp[1] = {1'b1, 17'h10000};
    bank.wp[2] = {1'b0, 17'h0FFFF};
    bank.wp[3] = {1'b1, 17'h0FFFF};
    for (int t = 0; t < REF_TREES; t++) bank.node[t*31][20] = t[0];
  endfunction

  // Grid of every crossing with this tag. A whole-grid copy becomes one assignment per tower in
  // the compiled bench, so the tests copy through this one function instead of inline.
  function automatic void plan_grid(mzg_link_sources sources, int tag, bit [15:0] grid[REF_ETA][REF_PHI]);
    /*verilator no_inline_task*/
    sources.planned[tag] = grid;
  endfunction

endpackage
