// Replacement state of one set as the L1 note gives it: a 3-bit PLRU tree,
// the line in each way and its valid bit.
class dc_plru_set;
  bit [2:0] tree;  // bit 0 pair, bit 1 way of pair 0, bit 2 way of pair 1
  bit valid[4];
  bit [33:0] line[4];
  bit known;  // false until a fill of the whole set has fixed the tree

  function void touch(int way);
    tree[0] = ~way[1];
    if (way < 2) tree[1] = ~way[0];
    else tree[2] = ~way[0];
  endfunction

  function int plru_way();
    return tree[0] ? 2 + int'(tree[2]) : int'(tree[1]);
  endfunction

  // An invalid way first, lowest number first, else the PLRU way or the first
  // unpinned way after it. Returns -1 with every way pinned.
  function int victim(bit pinned[4]);
    int first;
    for (int w = 0; w < 4; w++) if (!valid[w] && !pinned[w]) return w;
    first = plru_way();
    for (int k = 0; k < 4; k++) if (!pinned[(first + k) % 4]) return (first + k) % 4;
    return -1;
  endfunction

  function int way_of(bit [33:0] target);
    for (int w = 0; w < 4; w++) if (valid[w] && line[w] == target) return w;
    return -1;
  endfunction

  function void install(int way, bit [33:0] target);
    valid[way] = 1;
    line[way] = target;
    touch(way);
  endfunction

  function void invalidate(bit [33:0] target);
    int w = way_of(target);
    if (w >= 0) valid[w] = 0;
  endfunction

  function string describe();
    string text = $sformatf("tree %b", tree);
    for (int w = 0; w < 4; w++) text = {text, valid[w] ? $sformatf(" %0d:%h", w, line[w]) : $sformatf(" %0d:-", w)};
    return text;
  endfunction
endclass
