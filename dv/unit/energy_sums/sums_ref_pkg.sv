// Crossing generator and reference model of the energy sums, written from the specification.
package sums_ref_pkg;

  import mzg_pkg::*;

  localparam int unsigned MAX_ET = 4095;
  localparam int unsigned CORDIC_STEPS = 16;

  function automatic longint rne_real(real x);
    real f;
    real d;
    f = $floor(x);
    d = x - f;
    if (d > 0.5) return longint'(f) + 1;
    if (d < 0.5) return longint'(f);
    return (longint'(f) % 2 == 0) ? longint'(f) : longint'(f) + 1;
  endfunction

  // Round half to even of v / 2^s for v >= 0
  function automatic longint rne_shift(longint v, int s);
    longint q;
    longint r;
    longint half;
    q    = v >>> s;
    r    = v - (q <<< s);
    half = longint'(1) <<< (s - 1);
    if (r > half || (r == half && q[0])) q++;
    return q;
  endfunction

  function automatic longint sat16(longint v);
    return (v > 65535) ? 65535 : v;
  endfunction

  class sums_crossing;

    int unsigned et[ETA_ROWS][PHI_COLS];
    int unsigned noise_thr;
    int unsigned ht_thr;
    logic [NUM_QUADS-1:0] overflow;
    logic unlocked;
    logic bad_frame;
    longint column[PHI_COLS];  // thresholded column sums, set by reference()

    static longint cos_ref[PHI_COLS];
    static longint sin_ref[PHI_COLS];
    static longint atan_ref[CORDIC_STEPS];
    static longint gain_ref;

    // CONSTANTS
    static function void init_constants();
      real pi;
      real gain;
      pi = 3.14159265358979323846;
      for (int c = 0; c < PHI_COLS; c++) begin
        cos_ref[c] = rne_real(32768.0 * $cos((c + 0.5) * 2.0 * pi / 32.0));
        sin_ref[c] = rne_real(32768.0 * $sin((c + 0.5) * 2.0 * pi / 32.0));
      end
      gain = 1.0;
      for (int i = 0; i < CORDIC_STEPS; i++) begin
        atan_ref[i] = rne_real($atan(2.0 ** (-i)) * 65536.0 / (2.0 * pi));
        gain = gain / $sqrt(1.0 + 2.0 ** (-2 * i));
      end
      gain_ref = rne_real(65536.0 * gain);
    endfunction

    // GENERATORS
    function void clear();
      foreach (et[e, c]) et[e][c] = 0;
      noise_thr = 0;
      ht_thr    = 0;
      overflow  = '0;
      unlocked  = 1'b0;
      bad_frame = 1'b0;
    endfunction

    function void random_flags();
      overflow  = NUM_QUADS'($urandom);
      unlocked  = 1'($urandom);
      bad_frame = 1'($urandom);
    endfunction

    static function int unsigned random_threshold();
      case ($urandom_range(
          3
      ))
        0: return 0;
        1: return $urandom_range(16);
        2: return $urandom_range(200);
        default: return $urandom_range(MAX_ET);
      endcase
    endfunction

    function void make_random();
      int unsigned permille;
      int unsigned first;
      clear();
      case ($urandom_range(
          4
      ))
        0: begin  // sparse hard towers
          permille = $urandom_range(5, 120);
          foreach (et[e, c]) begin
            if ($urandom_range(999) < permille) et[e][c] = $urandom_range(MAX_ET);
          end
        end
        1: begin  // soft noise everywhere
          foreach (et[e, c]) et[e][c] = $urandom_range(20);
        end
        2: begin  // a few clusters over noise
          foreach (et[e, c]) et[e][c] = $urandom_range(6);
          repeat ($urandom_range(1, 5)) add_cluster();
        end
        3: begin  // dense, any value
          foreach (et[e, c]) et[e][c] = $urandom_range(MAX_ET);
        end
        default: begin  // one half of the grid saturated
          first = $urandom_range(PHI_COLS - 1);
          for (int e = 0; e < ETA_ROWS; e++) begin
            for (int c = 0; c < PHI_COLS / 2; c++) et[e][(first+c)%PHI_COLS] = MAX_ET;
          end
        end
      endcase
      noise_thr = random_threshold();
      ht_thr    = random_threshold();
      random_flags();
    endfunction

    function void add_cluster();
      int centre_eta;
      int centre_phi;
      centre_eta = $urandom_range(ETA_ROWS - 1);
      centre_phi = $urandom_range(PHI_COLS - 1);
      for (int de = -1; de <= 1; de++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          if (centre_eta + de >= 0 && centre_eta + de < ETA_ROWS) begin
            et[centre_eta+de][(centre_phi+dc+PHI_COLS)%PHI_COLS] = $urandom_range(MAX_ET);
          end
        end
      end
    endfunction

    // One to four deposits, half of them small so that many crossings land just above 20 GeV
    // where one output count weighs most, sometimes over noise
    function void make_accuracy();
      int unsigned largest;
      clear();
      if ($urandom_range(3) == 0) begin
        foreach (et[e, c]) et[e][c] = $urandom_range(4);
      end
      largest = $urandom_range(1) ? 60 : 1200;
      repeat ($urandom_range(
          1, 4
      )) begin
        et[$urandom_range(ETA_ROWS-1)][$urandom_range(PHI_COLS-1)] = $urandom_range(20, largest);
      end
      noise_thr = $urandom_range(2);
      ht_thr    = random_threshold();
    endfunction

    // GRID AT THE PORT
    // Fields other than ET are random because the sums must ignore them.
    function mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] packed_grid();
      mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] grid;
      for (int e = 0; e < ETA_ROWS; e++) begin
        for (int c = 0; c < PHI_COLS; c++) begin
          grid[e][c].et         = CAL_ET_W'(et[e][c]);
          grid[e][c].had        = HAD_W'($urandom);
          grid[e][c].fine_grain = 1'($urandom);
          grid[e][c].quality    = QUAL_W'($urandom);
        end
      end
      return grid;
    endfunction

    static function mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] noise_grid();
      mzg_ctower_t [ETA_ROWS-1:0][PHI_COLS-1:0] grid;
      for (int e = 0; e < ETA_ROWS; e++) begin
        for (int c = 0; c < PHI_COLS; c++) grid[e][c] = 16'($urandom);
      end
      return grid;
    endfunction

    // REFERENCE MODEL
    function mzg_sums_t reference(logic [TAG_W-1:0] tag);
      mzg_sums_t r;
      longint total;
      longint ht;
      longint ex;
      longint ey;
      longint x0;
      longint y0;
      longint x;
      longint y;
      longint x_old;
      longint z;

      total = 0;
      ht    = 0;
      ex    = 0;
      ey    = 0;
      for (int c = 0; c < PHI_COLS; c++) begin
        column[c] = 0;
        for (int e = 0; e < ETA_ROWS; e++) begin
          if (et[e][c] >= noise_thr) column[c] += et[e][c];
          if (et[e][c] >= ht_thr) ht += et[e][c];
        end
        total += column[c];
        ex += column[c] * cos_ref[c];
        ey += column[c] * sin_ref[c];
      end

      // rne of the magnitude with the sign kept, then negated
      x0 = (ex < 0) ? rne_shift(-ex, 10) : -rne_shift(ex, 10);
      y0 = (ey < 0) ? rne_shift(-ey, 10) : -rne_shift(ey, 10);

      if (x0 < 0) begin
        x = -x0;
        y = -y0;
        z = 32768;
      end else begin
        x = x0;
        y = y0;
        z = 0;
      end
      for (int i = 0; i < CORDIC_STEPS; i++) begin
        x_old = x;
        if (y >= 0) begin
          x = x + (y >>> i);
          y = y - (x_old >>> i);
          z = z + atan_ref[i];
        end else begin
          x = x - (y >>> i);
          y = y + (x_old >>> i);
          z = z - atan_ref[i];
        end
        z = z & 65535;
      end

      r                  = '0;
      r.valid            = 1'b1;
      r.tag              = tag;
      r.total_et         = SUM_W'(sat16(total));
      r.ht               = SUM_W'(sat16(ht));
      r.met              = SUM_W'(sat16(rne_shift(x * gain_ref, 19)));
      r.met_phi          = MET_PHI_W'(((z + 128) >>> 8) % 256);
      r.cluster_overflow = overflow;
      r.unlocked         = unlocked;
      r.bad_frame        = bad_frame;
      return r;
    endfunction

  endclass

endpackage
