class dc_log;
  static int errors;
  static longint cycle;
  static int max_errors = 40;

  static function void error(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= max_errors) $fatal(1, "cycle %0d: too many errors", cycle);
  endfunction
endclass

class dc_mem;
  bit [511:0] ref_line[bit [33:0]];  // latest value of every line
  bit [511:0] l2_line[bit [33:0]];  // what the L2 holds

  // Every line starts from a pattern of its address, so no two dwords match.
  function bit [511:0] start_value(bit [33:0] line);
    bit [511:0] value;
    for (int w = 0; w < 8; w++) begin
      value[w*64+:64] = {line[31:0] ^ 32'h5a5a_0f0f, 32'h9e37_79b9 * (w + 1) ^ {line[33:32], 30'h0}};
    end
    return value;
  endfunction

  function bit [511:0] get_ref(bit [33:0] line);
    if (!ref_line.exists(line)) ref_line[line] = get_l2(line);
    return ref_line[line];
  endfunction

  function bit [511:0] get_l2(bit [33:0] line);
    if (!l2_line.exists(line)) l2_line[line] = start_value(line);
    return l2_line[line];
  endfunction

  function bit [63:0] ref_dword(bit [33:0] line, int word);
    bit [511:0] value = get_ref(line);
    return value[word*64+:64];
  endfunction

  function void put_l2(bit [33:0] line, bit [511:0] value);
    void'(get_ref(line));
    l2_line[line] = value;
  endfunction

  // A store buffer write changes the latest value only.
  function void drain_write(bit [33:0] line, bit [63:0] mask, bit [511:0] data);
    bit [511:0] value = get_ref(line);
    for (int i = 0; i < 64; i++) if (mask[i]) value[i*8+:8] = data[i*8+:8];
    ref_line[line] = value;
  endfunction

  // An outside write happens in the L2 while this L1 holds no copy.
  function void outside_write(bit [33:0] line, bit [63:0] mask, bit [511:0] data);
    bit [511:0] value = get_l2(line);
    if (get_ref(line) != value) dc_log::error($sformatf("outside write to line %h while the L2 copy is stale", line));
    for (int i = 0; i < 64; i++) if (mask[i]) value[i*8+:8] = data[i*8+:8];
    l2_line[line] = value;
    ref_line[line] = value;
  endfunction

  function bit dirty(bit [33:0] line);
    return get_ref(line) != get_l2(line);
  endfunction

  // Reset loses every dirty line of the L1.
  function void lose_l1();
    foreach (ref_line[line]) ref_line[line] = get_l2(line);
  endfunction
endclass
