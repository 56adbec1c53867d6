class lk_mem;
  bit [511:0] lines[bit [33:0]];  // only lines that were ever written

  function new();
  endfunction

  // A byte never written reads as a mix of its address, so no two nearby bytes
  // are likely to match and a load from the wrong address shows up.
  static function bit [7:0] init_byte(bit [39:0] pa);
    bit [63:0] mix;
    mix = {24'h0, pa} * 64'h9e37_79b9_7f4a_7c15;
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hbf58_476d_1ce4_e5b9;
    mix = mix ^ (mix >> 32);
    return mix[7:0];
  endfunction

  function bit [511:0] init_line(bit [33:0] line);
    bit [511:0] value;
    for (int i = 0; i < 64; i++) value[i*8+:8] = init_byte({line, 6'(i)});
    return value;
  endfunction

  // LINE ACCESS
  function bit [511:0] read_line(bit [33:0] line);
    if (lines.exists(line)) return lines[line];
    return init_line(line);
  endfunction

  function void write_line(bit [33:0] line, bit [63:0] byte_mask, bit [511:0] data);
    bit [511:0] value = read_line(line);
    for (int i = 0; i < 64; i++) if (byte_mask[i]) value[i*8+:8] = data[i*8+:8];
    lines[line] = value;
  endfunction

  // BYTE AND DOUBLEWORD ACCESS
  function bit [7:0] read_byte(bit [39:0] pa);
    bit [511:0] value;
    if (!lines.exists(pa[39:6])) return init_byte(pa);
    value = lines[pa[39:6]];
    return value[pa[5:0]*8+:8];
  endfunction

  function void write_byte(bit [39:0] pa, bit [7:0] value);
    bit [511:0] data;
    data[pa[5:0]*8+:8] = value;
    write_line(pa[39:6], 64'h1 << pa[5:0], data);
  endfunction

  // pa is 8-byte aligned, and byte i of the doubleword is bits 8*i+7:8*i.
  function bit [63:0] read_dword(bit [39:0] pa);
    bit [511:0] value = read_line(pa[39:6]);
    return value[pa[5:3]*64+:64];
  endfunction

  function void write_dword(bit [39:0] pa, bit [7:0] mask, bit [63:0] data);
    bit [511:0] wide;
    wide[pa[5:3]*64+:64] = data;
    write_line(pa[39:6], 64'(mask) << (pa[5:3] * 8), wide);
  endfunction
endclass

class lk_outside_write;
  longint cycle;
  bit [39:0] pa;
  bit [7:0] mask;
  bit [63:0] data;
endclass
