// Register image and arithmetic of the pileup estimate, written from the specification.
package pileup_ref_pkg;

  import mzg_pkg::*;

  // WINDOW MAP, word addresses
  localparam int EDGE_ADDR = 'h000;  // edge i at EDGE_ADDR + i
  localparam int LAST_ADDR = 'h008;
  localparam int OFFSET_ADDR = 'h100;  // ring r, bin b at OFFSET_ADDR + PU_BINS * r + b
  localparam int WINDOW_WORDS = 'h400;

  localparam int MAX_COUNT = NUM_LANES * TOWER_WORDS * 2;
  localparam int MAX_RAW = (1 << RAW_ET_W) - 1;

  // PU_LAST fields
  localparam int LAST_BIN_LSB = 12;
  localparam int LAST_CROSSING_LSB = 16;

  function automatic int edge_reset(int i);
    return 96 * (i + 1);
  endfunction

  function automatic int ring_of(int lane, int half);
    return 2 * (lane % LANES_PER_QUAD) + half;
  endfunction

  // Towers of one lane word at or above the threshold on counted rings
  function automatic int word_count(int lane, logic [LANE_W-1:0] data, int threshold,
                                    logic [ETA_ROWS-1:0] ring_mask);
    int count = 0;
    for (int half = 0; half < 2; half++) begin
      int et = int'(data[16*half+:RAW_ET_W]);
      if (ring_mask[ring_of(lane, half)] && et >= threshold) count++;
    end
    return count;
  endfunction

  function automatic logic [31:0] last_word(int count, int bin, int crossing);
    logic [31:0] value = '0;
    value[PU_COUNT_W-1:0] = PU_COUNT_W'(count);
    value[LAST_BIN_LSB+:PU_BIN_W] = PU_BIN_W'(bin);
    value[LAST_CROSSING_LSB+:TAG_W] = TAG_W'(crossing);
    return value;
  endfunction

  function automatic bit is_table_addr(int addr);
    return (addr >= EDGE_ADDR && addr < EDGE_ADDR + PU_EDGES)
        || (addr >= OFFSET_ADDR && addr < OFFSET_ADDR + ETA_ROWS * PU_BINS);
  endfunction

  function automatic bit is_mapped(int addr, bit write);
    return is_table_addr(addr) || (addr == LAST_ADDR && !write);
  endfunction

  function automatic int offset_addr(int ring, int bin);
    return OFFSET_ADDR + PU_BINS * ring + bin;
  endfunction

  // EDGES AND OFFSETS
  class pu_table;
    int edges[PU_EDGES];
    int offsets[ETA_ROWS][PU_BINS];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (edges[i]) edges[i] = edge_reset(i);
      foreach (offsets[r, b]) offsets[r][b] = 0;
    endfunction

    function pu_table copy();
      pu_table other = new();
      other.edges = edges;
      other.offsets = offsets;
      return other;
    endfunction

    // Edges need not be ascending, so the bin is a count
    function int bin_of(int count);
      int bin = 0;
      foreach (edges[i]) if (edges[i] <= count) bin++;
      return bin;
    endfunction

    // Bits outside the fields are dropped on write
    function void write(int addr, logic [31:0] data);
      if (addr >= EDGE_ADDR && addr < EDGE_ADDR + PU_EDGES) begin
        edges[addr-EDGE_ADDR] = int'(data[RAW_ET_W-1:0]);
      end else if (addr >= OFFSET_ADDR && addr < OFFSET_ADDR + ETA_ROWS * PU_BINS) begin
        offsets[(addr-OFFSET_ADDR)/PU_BINS][(addr-OFFSET_ADDR)%PU_BINS] = int'(data[PU_OFFSET_W-1:0]);
      end
    endfunction

    function logic [31:0] read(int addr);
      if (addr >= EDGE_ADDR && addr < EDGE_ADDR + PU_EDGES) return 32'(edges[addr-EDGE_ADDR]);
      if (addr >= OFFSET_ADDR && addr < OFFSET_ADDR + ETA_ROWS * PU_BINS)
        return 32'(offsets[(addr-OFFSET_ADDR)/PU_BINS][(addr-OFFSET_ADDR)%PU_BINS]);
      return '0;
    endfunction
  endclass

endpackage
