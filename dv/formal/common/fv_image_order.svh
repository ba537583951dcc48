// Included inside a module that defines NUM_NODES, NUM_LEAVES, WP_BASE and LEAF_BASE.

// IMAGE WORDS
function automatic logic in_image(logic [11:0] pointer);
  return (32'(pointer[10:0]) < NUM_NODES) ||
      ((32'(pointer[10:0]) >= WP_BASE) && (32'(pointer[10:0]) < WP_BASE + NUM_WP)) ||
      ((32'(pointer[10:0]) >= LEAF_BASE) && (32'(pointer[10:0]) < LEAF_BASE + NUM_LEAVES));
endfunction

// Next image word of the scrub pointer: address order, bank 0 then bank 1
function automatic logic [11:0] pointer_step(logic [11:0] pointer);
  if (32'(pointer[10:0]) == NUM_NODES - 1) begin
    return {pointer[11], 11'(WP_BASE)};
  end else if (32'(pointer[10:0]) == WP_BASE + NUM_WP - 1) begin
    return {pointer[11], 11'(LEAF_BASE)};
  end else if (32'(pointer[10:0]) == LEAF_BASE + NUM_LEAVES - 1) begin
    return {!pointer[11], 11'(0)};
  end
  return {pointer[11], pointer[10:0] + 1'b1};
endfunction
