// Crossing generator and reference model of the jet finder, written from the specification.
package jet_ref_pkg;

  import mzg_pkg::*;

  // Signed copies of the package sizes, so that offsets below zero compare as numbers
  localparam int ROWS = int'(ETA_ROWS);
  localparam int COLS = int'(PHI_COLS);
  localparam int HALF = int'(JET_HALF);
  localparam int NEAR = int'(JET_STRIP_NEAR);
  localparam int FAR = int'(JET_STRIP_FAR);
  localparam int SENT = int'(NUM_JETS);
  localparam int MAX_ET = 4095;
  localparam int MAX_SUM = 65535;

  function automatic int sat16(longint v);
    return (v > MAX_SUM) ? MAX_SUM : int'(v);
  endfunction

  function automatic int wrap_phi(int phi);
    return ((phi % COLS) + COLS) % COLS;
  endfunction

  // One seed as the reference found it
  typedef struct {
    int eta;
    int phi;
    int raw;
    int strip[4];  // upper, lower, right, left
    int pileup;
    int et;
  } jet_seed_t;

  localparam int UPPER = 0;
  localparam int LOWER = 1;
  localparam int RIGHT = 2;
  localparam int LEFT = 3;

  class jet_crossing;

    int        et                                                                  [ROWS] [COLS];

    // Filled by reference(): every seed in index order, the counted jets in rank order and the
    // cases the cover points ask for
    jet_seed_t seeds                                                               [   $];
    jet_seed_t ranked                                                              [   $];
    bit        clamped;  // pileup above the raw sum of a seed, with subtraction on
    bit        saturated;  // a counted jet above 65535 before sat16
    bit        ht_saturated;
    bit        ht_excluded;  // a counted jet below JET_HT_THR

    // GRID
    function void clear();
      foreach (et[e, c]) et[e][c] = 0;
    endfunction

    function void put(int eta, int phi, int value);
      if (eta >= 0 && eta < ROWS) et[eta][wrap_phi(phi)] = value;
    endfunction

    function void add(int eta, int phi, int value);
      int sum;
      if (eta < 0 || eta >= ROWS) return;
      sum = et[eta][wrap_phi(phi)] + value;
      et[eta][wrap_phi(phi)] = (sum > MAX_ET) ? MAX_ET : sum;
    endfunction

    function int energy(int eta, int phi);
      if (eta < 0 || eta >= ROWS) return 0;
      return et[eta][wrap_phi(phi)];
    endfunction

    function int box_sum(int eta_low, int eta_high, int phi_low, int phi_high);
      int sum = 0;
      for (int e = eta_low; e <= eta_high; e++) begin
        for (int p = phi_low; p <= phi_high; p++) sum += energy(e, p);
      end
      return sum;
    endfunction

    function jet_crossing copy();
      jet_crossing c = new();
      c.et = et;
      return c;
    endfunction

    // GENERATORS
    function void flat(int k);
      foreach (et[e, c]) et[e][c] = k;
    endfunction

    // Poisson counts by multiplying uniform draws, good for small means
    static function int poisson(real mean);
      real limit = $exp(-mean);
      real product = 1.0;
      int  k = 0;
      do begin
        product = product * ($urandom() / 4294967296.0);
        k++;
      end while (product > limit);
      return k - 1;
    endfunction

    function void poisson_pileup(real mean);
      foreach (et[e, c]) add(e, c, poisson(mean));
    endfunction

    // A centre tower and its eight neighbours, added to what the grid holds
    function void add_compact(int eta, int phi, int centre, int ring);
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++)
        add(eta + de, phi + dp, (de == 0 && dp == 0) ? centre : ring);
      end
    endfunction

    // A jet of total ET split between the centre and its neighbours, returned as the ET that
    // lies inside the grid
    function int add_jet(int eta, int phi, int total);
      int centre = (total + 1) / 2;
      int rest = total - centre;
      int own = 0;
      for (int k = 0; k < 8; k++) begin
        int de = (k < 3) ? -1 : (k < 5) ? 0 : 1;
        int dp = (k < 3) ? k - 1 : (k == 3) ? -1 : (k == 4) ? 1 : k - 6;
        int share = rest / 8 + ((k < rest % 8) ? 1 : 0);
        if (eta + de >= 0 && eta + de < ROWS) begin
          add(eta + de, phi + dp, share);
          own += share;
        end
      end
      add(eta, phi, centre);
      return own + centre;
    endfunction

    // Seeds on rows base + 5b + offset[column] of columns first + 5k, 30 in all when the
    // offsets stay below four
    function void lattice(int value, int first, int offset[6], bit vary);
      for (int b = 0; b < 5; b++) begin
        for (int k = 0; k < 6; k++) begin
          put(5 * b + offset[k], first + 5 * k,
              vary ? 1 + (value + 37 * b + 11 * k) % MAX_ET : value);
        end
      end
    endfunction

    // Styles: sparse hard towers, soft noise with compact jets, dense any value, saturated
    // regions, seeds at the edges, a lattice, flat pileup with a jet
    function void make_random(int style);
      clear();
      case (style)
        0: begin
          int permille = $urandom_range(3, 80);
          foreach (et[e, c]) if ($urandom_range(999) < permille) et[e][c] = $urandom_range(MAX_ET);
        end
        1: begin
          int noise = $urandom_range(0, 6);
          foreach (et[e, c]) et[e][c] = $urandom_range(noise);
          repeat ($urandom_range(
              1, 10
          )) begin
            add_compact($urandom_range(ROWS - 1), $urandom_range(COLS - 1), $urandom_range(20, 1500
                        ), $urandom_range(0, 300));
          end
        end
        2: begin
          foreach (et[e, c]) et[e][c] = $urandom_range(MAX_ET);
        end
        3: begin
          foreach (et[e, c]) et[e][c] = $urandom_range(0, 50);
          repeat ($urandom_range(
              1, 4
          )) begin
            int eta = $urandom_range(ROWS - 1);
            int phi = $urandom_range(COLS - 1);
            int half = $urandom_range(1, 5);
            for (int de = -half; de <= half; de++) begin
              for (int dp = -half; dp <= half; dp++)
              put(eta + de, phi + dp, MAX_ET - $urandom_range(0, 2));
            end
          end
        end
        4: begin
          foreach (et[e, c]) et[e][c] = ($urandom_range(3) == 0) ? $urandom_range(0, 8) : 0;
          repeat ($urandom_range(
              1, 6
          )) begin
            int eta = $urandom_range(1) ? $urandom_range(0, 2) : $urandom_range(21, 23);
            int phi = $urandom_range(1) ? $urandom_range(0, 4) : $urandom_range(27, 31);
            add_compact(eta, phi, $urandom_range(30, MAX_ET), $urandom_range(0, 400));
          end
        end
        5: begin
          int offset[6];
          foreach (offset[k]) offset[k] = $urandom_range(0, 3);
          lattice($urandom_range(1, MAX_ET), $urandom_range(COLS - 1), offset, 1'($urandom));
          if ($urandom_range(1)) foreach (et[e, c]) add(e, c, $urandom_range(0, 3));
        end
        default: begin
          flat($urandom_range(0, 30));
          void'(add_jet(
              $urandom_range(ROWS - 1), $urandom_range(COLS - 1), $urandom_range(40, 3000)
          ));
        end
      endcase
    endfunction

    // GRID AT THE PORT
    // Every field but ET is random, because the jet finder reads ET alone.
    function mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] packed_grid();
      mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] grid;
      for (int e = 0; e < ROWS; e++) begin
        for (int c = 0; c < COLS; c++) begin
          grid[e][c]    = 18'($urandom());
          grid[e][c].et = CAL_ET_W'(et[e][c]);
        end
      end
      return grid;
    endfunction

    // REFERENCE MODEL
    // The key of (eta, phi) beats that of a window tower with a lower index only when larger,
    // and one with a higher index when at least equal.
    function bit is_seed(int eta, int phi, int seed_thr);
      int centre = et[eta][phi];
      if (centre < seed_thr) return 0;
      for (int de = -HALF; de <= HALF; de++) begin
        for (int dp = -HALF; dp <= HALF; dp++) begin
          int e = eta + de;
          int p = wrap_phi(phi + dp);
          if ((de != 0 || dp != 0) && e >= 0 && e < ROWS) begin
            if (e * COLS + p < eta * COLS + phi) begin
              if (!(centre > et[e][p])) return 0;
            end else begin
              if (!(centre >= et[e][p])) return 0;
            end
          end
        end
      end
      return 1;
    endfunction

    function mzg_jets_t reference(logic [TAG_W-1:0] tag, int seed_thr, bit pu_en, int ht_thr);
      mzg_jets_t r;
      jet_seed_t s;
      longint ht;
      int largest;

      seeds.delete();
      ranked.delete();
      clamped      = 1'b0;
      saturated    = 1'b0;
      ht_saturated = 1'b0;
      ht_excluded  = 1'b0;

      for (int eta = 0; eta < ROWS; eta++) begin
        for (int phi = 0; phi < COLS; phi++) begin
          if (is_seed(eta, phi, seed_thr)) begin
            s.eta = eta;
            s.phi = phi;
            s.raw = box_sum(eta - HALF, eta + HALF, phi - HALF, phi + HALF);
            s.strip[UPPER] = box_sum(eta + NEAR, eta + FAR, phi - HALF, phi + HALF);
            s.strip[LOWER] = box_sum(eta - FAR, eta - NEAR, phi - HALF, phi + HALF);
            s.strip[RIGHT] = box_sum(eta - HALF, eta + HALF, phi + NEAR, phi + FAR);
            s.strip[LEFT] = box_sum(eta - HALF, eta + HALF, phi - FAR, phi - NEAR);
            largest = 0;
            s.pileup = 0;
            foreach (s.strip[k]) begin
              s.pileup += s.strip[k];
              if (s.strip[k] > largest) largest = s.strip[k];
            end
            s.pileup -= largest;
            if (pu_en) begin
              s.et = sat16((s.raw > s.pileup) ? s.raw - s.pileup : 0);
              if (s.raw < s.pileup) clamped = 1'b1;
              if (s.raw - s.pileup > MAX_SUM) saturated = 1'b1;
            end else begin
              s.et = sat16(s.raw);
              if (s.raw > MAX_SUM) saturated = 1'b1;
            end
            seeds.push_back(s);
            if (s.et > 0) ranked.push_back(s);
          end
        end
      end

      // Seeds are found in index order, so a stable sort by ET keeps ties in index order
      for (int i = 1; i < ranked.size(); i++) begin
        s = ranked[i];
        for (int j = i - 1; j >= -1; j--) begin
          if (j < 0 || ranked[j].et >= s.et) begin
            ranked[j+1] = s;
            break;
          end
          ranked[j+1] = ranked[j];
        end
      end

      ht = 0;
      foreach (ranked[i]) begin
        if (ranked[i].et >= ht_thr) ht += ranked[i].et;
        else ht_excluded = 1'b1;
      end
      ht_saturated = ht > MAX_SUM;

      r            = '0;
      r.valid      = 1'b1;
      r.tag        = tag;
      r.count      = JET_COUNT_W'(ranked.size());
      r.overflow   = ranked.size() > SENT;
      r.ht         = SUM_W'(sat16(ht));
      r.pu_en      = pu_en;
      for (int k = 0; k < SENT && k < ranked.size(); k++) begin
        r.jets[k].valid = 1'b1;
        r.jets[k].eta   = ETA_W'(ranked[k].eta);
        r.jets[k].phi   = PHI_W'(ranked[k].phi);
        r.jets[k].et    = JET_ET_W'(ranked[k].et);
      end
      return r;
    endfunction

    function string seed_text();
      string text = "";
      foreach (seeds[i]) begin
        text = {
          text,
          $sformatf(
              " (%0d,%0d) R %0d strips %0d/%0d/%0d/%0d P %0d J %0d",
              seeds[i].eta,
              seeds[i].phi,
              seeds[i].raw,
              seeds[i].strip[UPPER],
              seeds[i].strip[LOWER],
              seeds[i].strip[RIGHT],
              seeds[i].strip[LEFT],
              seeds[i].pileup,
              seeds[i].et
          )
        };
      end
      return text;
    endfunction

  endclass

  function automatic string jets_text(mzg_jets_t j);
    string text = $sformatf(
        "tag %0d count %0d overflow %0b ht %0d pu_en %0b jets",
        j.tag,
        j.count,
        j.overflow,
        j.ht,
        j.pu_en
    );
    for (int k = 0; k < NUM_JETS; k++) begin
      if (j.jets[k] != '0) begin
        text = {
          text,
          $sformatf(
              " [%0d](%0d,%0d) %0d%s",
              k,
              j.jets[k].eta,
              j.jets[k].phi,
              j.jets[k].et,
              j.jets[k].valid ? "" : " not valid"
          )
        };
      end
    end
    return text;
  endfunction

  // WORKED CASES
  // The numbers of the specification's edge and neighbour cases, and the seed rules, each
  // worked out by hand and compared with the reference. Returns the number of mismatches.
  class worked_cases;

    static int failures;
    static int checks;

    static function void expect_seed(string name, jet_crossing x, int eta, int phi, int raw,
                                     int pileup, int et);
      checks++;
      foreach (x.seeds[i]) begin
        if (x.seeds[i].eta == eta && x.seeds[i].phi == phi) begin
          if (x.seeds[i].raw != raw || x.seeds[i].pileup != pileup || x.seeds[i].et != et) begin
            failures++;
            $error("%s: seed (%0d,%0d) R %0d P %0d J %0d, worked R %0d P %0d J %0d", name, eta,
                   phi, x.seeds[i].raw, x.seeds[i].pileup, x.seeds[i].et, raw, pileup, et);
          end
          return;
        end
      end
      failures++;
      $error("%s: no seed at (%0d,%0d), seeds:%s", name, eta, phi, x.seed_text());
    endfunction

    static function void expect_seed_count(string name, jet_crossing x, int count);
      checks++;
      if (x.seeds.size() != count) begin
        failures++;
        $error("%s: %0d seeds, worked %0d:%s", name, x.seeds.size(), count, x.seed_text());
      end
    endfunction

    static function void expect_list(string name, mzg_jets_t r, int count, bit overflow, int ht);
      checks++;
      if (r.count != count || r.overflow != overflow || r.ht != ht) begin
        failures++;
        $error("%s: count %0d overflow %0b HT %0d, worked count %0d overflow %0b HT %0d", name,
               r.count, r.overflow, r.ht, count, overflow, ht);
      end
    endfunction

    static function int run();
      jet_crossing x = new();
      mzg_jets_t r;
      int offset[6] = '{0, 0, 0, 0, 0, 0};
      int stagger[6] = '{0, 1, 2, 0, 1, 2};
      failures = 0;
      checks   = 0;

      // Seed at eta 0 under flat k with a raw sum over the 45 towers in the grid
      for (int k = 1; k <= 4095; k = k * 4 + 3) begin
        x.clear();
        x.flat(k);
        r = x.reference('0, k, 1'b1, 0);
        expect_seed_count($sformatf("flat %0d at the threshold", k), x, 1);
        expect_seed($sformatf("flat %0d", k), x, 0, 0, 45 * k, 30 * k, 15 * k);
        r = x.reference('0, k, 1'b0, 0);
        expect_seed($sformatf("flat %0d without subtraction", k), x, 0, 0, 45 * k, 30 * k,
                    (45 * k > MAX_SUM) ? MAX_SUM : 45 * k);
        r = x.reference('0, k + 1, 1'b1, 0);
        expect_seed_count($sformatf("flat %0d below the threshold", k), x, 0);
      end

      // Three single-tower jets at phi 5, 10 and 15
      x.clear();
      x.put(12, 5, 700);
      x.put(12, 10, 700);
      x.put(12, 15, 700);
      r = x.reference('0, 1, 1'b1, 0);
      expect_seed("three towers, left", x, 12, 5, 700, 0, 700);
      expect_seed("three towers, middle", x, 12, 10, 700, 700, 0);
      expect_seed("three towers, right", x, 12, 15, 700, 0, 700);
      expect_list("three towers", r, 2, 1'b0, 1400);

      // Three compact jets of 100 and eight towers of 20 at the same places
      x.clear();
      x.add_compact(12, 5, 100, 20);
      x.add_compact(12, 10, 100, 20);
      x.add_compact(12, 15, 100, 20);
      r = x.reference('0, 1, 1'b1, 0);
      expect_seed_count("three compact jets", x, 3);
      expect_seed("compact, left", x, 12, 5, 320, 0, 320);
      expect_seed("compact, middle", x, 12, 10, 380, 200, 180);
      expect_seed("compact, right", x, 12, 15, 320, 0, 320);
      expect_list("three compact jets", r, 3, 1'b0, 820);
      checks++;
      if (r.jets[0].eta != 12 || r.jets[0].phi != 5 || r.jets[1].phi != 15 || r.jets[2].phi != 10
          || r.jets[2].et != 180 || r.jets[3] != '0) begin
        failures++;
        $error("three compact jets: order %s", jets_text(r));
      end

      // Lattice of 30 equal single towers, and the same with three adjacent rows holding six
      for (int v = 0; v < 2; v++) begin
        x.clear();
        if (v == 0) x.lattice(900, 0, offset, 1'b0);
        else x.lattice(900, 0, stagger, 1'b0);
        r = x.reference('0, 1, 1'b1, 0);
        expect_seed_count("lattice", x, 30);
        expect_list("lattice with subtraction", r, 0, 1'b0, 0);
        if (v == 0) begin
          expect_seed("lattice corner", x, 0, 0, 900, 1800, 0);
          expect_seed("lattice inside", x, 10, 10, 900, 2700, 0);
        end
        r = x.reference('0, 1, 1'b0, 0);
        expect_list("lattice without subtraction", r, 30, 1'b1, 27000);
      end

      // Under flat k >= JET_SEED_THR the corner at (0,0) is a seed beside an isolated jet
      x.clear();
      x.flat(6);
      x.add_compact(12, 16, 300, 40);
      r = x.reference('0, 5, 1'b1, 0);
      expect_seed_count("corner beside a jet", x, 2);
      expect_seed("corner beside a jet", x, 0, 0, 270, 180, 90);
      expect_seed("jet over flat pileup", x, 12, 16, 300 + 8 * 40 + 81 * 6, 81 * 6, 620);

      // Flat k below JET_SEED_THR under an isolated jet comes back exactly inside the strips'
      // reach, on rows of every remainder modulo three
      for (int eta = FAR; eta < ROWS - FAR; eta++) begin
        x.clear();
        x.flat(9);
        x.add_compact(eta, eta + 3, 250, 15);
        r = x.reference('0, 10, 1'b1, 0);
        expect_seed_count($sformatf("jet at row %0d over pileup", eta), x, 1);
        expect_seed($sformatf("jet at row %0d over pileup", eta), x, eta, wrap_phi(eta + 3),
                    370 + 81 * 9, 81 * 9, 370);
      end

      // Equal towers four and five apart, in eta, in phi and across the phi wrap
      x.clear();
      x.put(6, 10, 50);
      x.put(10, 10, 50);
      void'(x.reference('0, 1, 1'b1, 0));
      expect_seed_count("equal towers four rows apart", x, 1);
      expect_seed("equal towers four rows apart", x, 6, 10, 100, 0, 100);
      x.put(10, 10, 0);
      x.put(11, 10, 50);
      void'(x.reference('0, 1, 1'b1, 0));
      expect_seed_count("equal towers five rows apart", x, 2);
      x.clear();
      x.put(6, 30, 50);
      x.put(6, 2, 50);
      void'(x.reference('0, 1, 1'b1, 0));
      expect_seed_count("equal towers four columns apart over the wrap", x, 1);
      expect_seed("equal towers four columns apart over the wrap", x, 6, 2, 100, 0, 100);
      x.put(6, 2, 0);
      x.put(6, 3, 50);
      void'(x.reference('0, 1, 1'b1, 0));
      expect_seed_count("equal towers five columns apart over the wrap", x, 2);
      expect_seed("equal towers five columns apart over the wrap", x, 6, 30, 50, 0, 50);

      // A window of 81 saturated towers peaked at its centre, a saturated block seeded at its
      // corner, and a saturated grid
      x.clear();
      for (int de = -4; de <= 4; de++)
      for (int dp = -4; dp <= 4; dp++) x.put(12 + de, 20 + dp, MAX_ET - 1);
      x.put(12, 20, MAX_ET);
      r = x.reference('0, MAX_ET, 1'b1, 0);
      expect_seed_count("saturated window", x, 1);
      expect_seed("saturated window", x, 12, 20, 81 * MAX_ET - 80, 0, MAX_SUM);
      x.put(12, 20, MAX_ET - 1);
      r = x.reference('0, 1, 1'b1, 0);
      expect_seed_count("saturated block", x, 1);
      expect_seed("saturated block", x, 8, 16, 25 * (MAX_ET - 1), 15 * (MAX_ET - 1),
                  10 * (MAX_ET - 1));
      x.flat(MAX_ET);
      r = x.reference('0, MAX_ET, 1'b1, 0);
      expect_seed("saturated grid", x, 0, 0, 45 * MAX_ET, 30 * MAX_ET, 15 * MAX_ET);

      // Ranking ties and HT at JET_HT_THR
      x.clear();
      for (int k = 0; k < 9; k++) x.put(3 + 5 * (k / 3), 7 + 6 * (k % 3), (k == 4) ? 40 : 30);
      r = x.reference('0, 1, 1'b0, 30);
      expect_list("nine towers", r, 9, 1'b1, 280);
      checks++;
      if (r.jets[0].eta != 8 || r.jets[0].phi != 13 || r.jets[1].eta != 3 || r.jets[1].phi != 7
          || r.jets[6].eta != 13 || r.jets[6].phi != 7) begin
        failures++;
        $error("nine towers: order %s", jets_text(r));
      end
      r = x.reference('0, 1, 1'b0, 31);
      expect_list("nine towers over 30", r, 9, 1'b1, 40);

      $display("reference worked cases: %0d checks, %0d failed", checks, failures);
      return failures;
    endfunction

  endclass

endpackage
