// plain reference of the trie-node child index, for the checkers
// Returns the signed child index of Algorithm 5, with the comparison directions of the worked example.
function automatic integer tnode_ref_index(input [255:0] word, input [127:0] key);
  integer stride;
  integer offset;
  integer low_count;
  integer high_count;
  integer value;
  integer last_low;
  integer hits;
  integer entry;
  integer j;
  begin
    stride = {28'd0, word[253:250]};
    offset = {25'd0, word[249:243]};
    low_count = {29'd0, word[242:240]};
    high_count = {29'd0, word[239:237]};

    value = 0;
    for (j = 0; j < 10; j = j + 1) begin
      if (j < stride) value = value * 2 + ((offset + j < 128) ? {31'd0, key[127-offset-j]} : 0);
    end

    last_low = -1;
    for (j = 0; j < 5; j = j + 1) begin
      if (j + 1 == low_count) last_low = {22'd0, word[220-10*j-:10]};
    end

    hits = 0;
    if (low_count > 0 && value <= last_low) begin
      for (j = 0; j < 5; j = j + 1) begin
        entry = {22'd0, word[220-10*j-:10]};
        if (j < low_count && entry < value) hits = hits + 1;
      end
      tnode_ref_index = hits;
    end else if (high_count > 0 && value >= {22'd0, word[170:161]}) begin
      for (j = 0; j < 5; j = j + 1) begin
        entry = {22'd0, word[170-10*j-:10]};
        if (j < high_count && entry <= value) hits = hits + 1;
      end
      tnode_ref_index = hits - 1 + {22'd0, word[170:161]} - last_low + low_count - 1;
    end else begin
      tnode_ref_index = value - last_low + low_count - 1;
    end
  end
endfunction

// node fields that the format rules refuse, before the child index is known
function automatic tnode_ref_field_error(input [253:235] word, input last_level);
  integer stride;
  begin
    stride = {28'd0, word[253:250]};
    tnode_ref_field_error = stride == 0 || stride > 10 || stride + {25'd0, word[249:243]} > 128 ||
        word[242:240] > 5 || word[239:237] > 5 || word[236:235] == 2'd3 || last_level;
  end
endfunction
