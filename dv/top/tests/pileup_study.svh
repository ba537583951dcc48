// PILEUP STUDY (outside CI)
// Crossings read from a file run through the block in one orbit, and lanes 0 to 2 of every
// output frame go to a dump that dv/pileup/pileup_report.py reads. The crossings of the file
// follow PU_STUDY_LEAD empty ones, among which the model swap lands.
localparam int PU_STUDY_LEAD  = 16;
localparam int PU_STUDY_TAIL  = 4;
localparam int PU_STUDY_DEPTH = 4;
localparam int PU_STUDY_SEED_THR = 50;   // calibrated counts, above every pileup tower

int        pu_study_fd;          // dump, 0 while closed
int        pu_study_frames;      // frames seen since reset, frame k is crossing k
int        pu_study_word;
bit [31:0] pu_study_words[REF_OUT_LANES][9];

// Frame k of a run without re-timing is crossing k; the report checks each CRC against it.
always @(posedge clk) begin
  if (!rst_n) begin
    pu_study_frames = 0;
    pu_study_word = -1;
  end else if (out_valid[0] === 1'b1) begin
    if (out_sof[0] === 1'b1) pu_study_word = 0;
    if (pu_study_word >= 0 && pu_study_word < 9) begin
      for (int i = 0; i < REF_OUT_LANES; i++) pu_study_words[i][pu_study_word] = out_data[i];
      pu_study_word++;
      if (pu_study_word == 9) begin
        if (pu_study_fd != 0) begin
          $fwrite(pu_study_fd, "frame %0d", pu_study_frames);
          for (int i = 0; i < REF_OUT_LANES; i++)
            for (int j = 0; j < 9; j++) $fwrite(pu_study_fd, " %08h", pu_study_words[i][j]);
          $fwrite(pu_study_fd, "\n");
        end
        pu_study_frames++;
      end
    end
  end
end

// Grids of the crossing file, raw tower words in eta-major order
task automatic pu_study_read_crossings(string path, output int count);
  int fd;
  int index;
  bit [15:0] grid[REF_ETA][REF_PHI];
  count = 0;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("pileup study: cannot open crossing file %s", path), 1);
    return;
  end
  if ($fscanf(fd, "%d", count) != 1 || count < 1 || PU_STUDY_LEAD + count + PU_STUDY_TAIL > 4095) begin
    fail($sformatf("pileup study: %s does not start with a crossing count of 1 to %0d", path,
                   4095 - PU_STUDY_LEAD - PU_STUDY_TAIL), 1);
    count = 0;
    $fclose(fd);
    return;
  end
  for (int n = 0; n < count; n++) begin
    if ($fscanf(fd, "%d", index) != 1 || index != n) begin
      fail($sformatf("pileup study: %s, crossing %0d missing or out of order", path, n), 1);
      count = 0;
      break;
    end
    for (int eta = 0; eta < REF_ETA; eta++) begin
      for (int phi = 0; phi < REF_PHI; phi++) begin
        bit [15:0] value;
        if ($fscanf(fd, "%h", value) != 1) begin
          fail($sformatf("pileup study: %s, crossing %0d cut short at eta %0d, phi %0d", path, n, eta, phi), 1);
          count = 0;
          $fclose(fd);
          return;
        end
        grid[eta][phi] = value;
      end
    end
    plan_grid(sources, PU_STUDY_LEAD + n, grid);
  end
  $fclose(fd);
endtask

// Threshold, ring mask, edges and, when offsets is set, the offsets of a table file, written
// over APB before timing is established
task automatic pu_study_write_table(string path, bit offsets, output int tower_thr);
  int fd;
  int line_number;
  int writes;
  string line;
  string key;
  int a;
  int b;
  int value[REF_PU_BINS];
  tower_thr = -1;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("pileup study: cannot open table %s", path), 1);
    return;
  end
  line_number = 0;
  writes = 0;
  while ($fgets(line, fd) != 0) begin
    line_number++;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    void'($sscanf(line, "%s", key));
    if (key == "tower_thr" && $sscanf(line, "%s %d", key, a) == 2) begin
      apb_write(A_PU_TOWER_THR, 32'(a));
      tower_thr = a;
      writes++;
    end else if (key == "ring_mask" && $sscanf(line, "%s %d", key, a) == 2) begin
      apb_write(A_PU_RING_MASK, 32'(a));
      writes++;
    end else if (key == "edge" && $sscanf(line, "%s %d %d", key, a, b) == 3 && a >= 0 && a < REF_PU_EDGES) begin
      apb_write(A_PU_EDGE + 4 * a, 32'(b));
      writes++;
    end else if (key == "offset" && $sscanf(line, "%s %d %d %d %d %d %d %d %d %d", key, a, value[0], value[1],
                                           value[2], value[3], value[4], value[5], value[6], value[7]) == 10 &&
                 a >= 0 && a < REF_ETA) begin
      if (offsets) begin
        for (int bin = 0; bin < REF_PU_BINS; bin++) begin
          apb_write(A_PU_OFFSET + 4 * (REF_PU_BINS * a + bin), 32'(value[bin]));
          writes++;
        end
      end
    end else if (key != "class") begin
      fail($sformatf("pileup study: %s:%0d unparsed line '%s'", path, line_number, line), 1);
    end
  end
  $fclose(fd);
  check(tower_thr > 0 && writes == 2 + REF_PU_EDGES + (offsets ? REF_PU_BINS * REF_ETA : 0),
        $sformatf("pileup study: %0d register writes from %s", writes, path));
endtask

task automatic test_pileup_study();
  string crossings_path;
  string dump_path;
  string table_path;
  bit    offsets;
  bit    jet_pu_en;
  int    count;
  int    orbit;
  int    tower_thr;
  mzg_ref_bank bank;

  if (!$value$plusargs("PU_CROSSINGS=%s", crossings_path) || !$value$plusargs("PU_DUMP=%s", dump_path)) begin
    fail("pileup study: +PU_CROSSINGS and +PU_DUMP name the crossing file and the dump", 1);
    return;
  end
  offsets = $test$plusargs("PU_OFFSETS");
  jet_pu_en = $test$plusargs("PU_JET_EN");
  pu_study_read_crossings(crossings_path, count);
  if (count == 0) return;
  orbit = PU_STUDY_LEAD + count + PU_STUDY_TAIL;

  // crossings without a planned grid are empty
  sources.style = SCENE_EMPTY;
  sources.style_mix = 0;
  sources.orbit_len = orbit;
  configure(orbit, PU_STUDY_DEPTH);
  random_skews(PU_STUDY_DEPTH);
  apb_write(A_SEED_THR, 32'(PU_STUDY_SEED_THR));
  apb_write(A_JET_SEED_THR, 32'(PU_STUDY_SEED_THR));
  apb_write(A_JET_PU_EN, 32'(jet_pu_en));

  // the table's threshold and edges go in with the offsets zero too, so both runs bin alike
  tower_thr = 1;
  if ($value$plusargs("PU_TABLE=%s", table_path)) pu_study_write_table(table_path, offsets, tower_thr);
  else if (offsets) fail("pileup study: +PU_OFFSETS without +PU_TABLE", 1);

  // every candidate with a seed passes working point 0, so list 0 holds the twelve largest
  bank = new();
  route_model(bank, 1);
  load_model(bank, 1, 0);

  pu_study_fd = $fopen(dump_path, "w");
  if (pu_study_fd == 0) begin
    fail($sformatf("pileup study: cannot write %s", dump_path), 1);
    return;
  end
  $fwrite(pu_study_fd, "# lead %0d crossings %0d orbit %0d offsets %0d jet_pu_en %0d tower_thr %0d\n", PU_STUDY_LEAD,
          count, orbit, offsets, jet_pu_en, tower_thr);

  start_traffic(40);
  wait_for_step();
  while (!predictor.running) @(predictor_stepped);
  apb_write(A_MODEL_SWAP, swap_word(2'b01, (predictor.crossing + 3) % orbit));
  while (pu_study_frames < PU_STUDY_LEAD + count) @(posedge clk);
  $fclose(pu_study_fd);
  pu_study_fd = 0;
  $display("pileup study: %0d frames written to %s", PU_STUDY_LEAD + count, dump_path);
  apb_expect(A_TAG_ERR_COUNT, 32'h0, 32'h0000_FFFF, "no tag errors in the pileup study");
endtask

`MZG_TOP_TEST("pileup_study", test_pileup_study())
