// Stored bit flips for the RAM macro models, requested by the testbench
package csw_ram_model_pkg;

`ifndef SYNTHESIS
  localparam int unsigned MAX_WIDTH = 2048;

  typedef logic [MAX_WIDTH-1:0] word_t;

  // Macro models, as they register at time 0
  string       tile_path[$];
  int unsigned tile_depth[$];
  int unsigned tile_width[$];

  // Flips waiting for their macro's next clock edge
  string       flip_path[$];
  int unsigned flip_addr[$];
  word_t       flip_mask[$];

  function automatic void register(string path, int unsigned depth, int unsigned width);
    tile_path.push_back(path);
    tile_depth.push_back(depth);
    tile_width.push_back(width);
  endfunction

  // Tile row and column of a macro in a RAM wrapper, from the end of its path
  // (".g_macro.g_row[R].g_col[C].u_macro")
  function automatic bit tile_of(string ram, string path, output int row, output int col);
    string rest;
    int    close;
    string prefix;
    prefix = {ram, ".g_macro.g_row["};
    row = 0;
    col = 0;
    if (path.len() <= prefix.len() || path.substr(0, prefix.len() - 1) != prefix) return 0;
    rest = path.substr(prefix.len(), path.len() - 1);
    close = 0;
    while (close < rest.len() && rest[close] != "]") close++;
    row = rest.substr(0, close - 1).atoi();
    rest = rest.substr(close + 1, rest.len() - 1);
    if (rest.len() < 7 || rest.substr(0, 6) != ".g_col[") return 0;
    rest = rest.substr(7, rest.len() - 1);
    close = 0;
    while (close < rest.len() && rest[close] != "]") close++;
    col = rest.substr(0, close - 1).atoi();
    return 1;
  endfunction

  // Two flips of one word before its next edge are merged, because a model
  // applies one flip per word and edge
  function automatic void queue_flip(string path, int unsigned addr, word_t mask);
    foreach (flip_path[i]) begin
      if (flip_path[i] == path && flip_addr[i] == addr) begin
        flip_mask[i] ^= mask;
        return;
      end
    end
    flip_path.push_back(path);
    flip_addr.push_back(addr);
    flip_mask.push_back(mask);
  endfunction

  // Flip the stored bits of mask in word addr of the wrapper at path ram.
  // Returns the number of macros that take a part, 0 when the wrapper has
  // no macro models (a flop array) or addr is outside them.
  function automatic int flip(string ram, int unsigned addr, word_t mask);
    int taken;
    taken = 0;
    foreach (tile_path[t]) begin
      int    row;
      int    col;
      word_t part;
      if (!tile_of(ram, tile_path[t], row, col)) continue;
      if (addr / tile_depth[t] != row) continue;
      part = (mask >> (col * tile_width[t])) & ((word_t'(1) << tile_width[t]) - 1);
      taken++;
      if (part == '0) continue;
      queue_flip(tile_path[t], addr % tile_depth[t], part);
    end
    return taken;
  endfunction

  // The flips of one macro, taken off the queue
  function automatic bit take(string path, output int unsigned addr, output word_t mask);
    foreach (flip_path[i]) begin
      if (flip_path[i] != path) continue;
      addr = flip_addr[i];
      mask = flip_mask[i];
      flip_path.delete(i);
      flip_addr.delete(i);
      flip_mask.delete(i);
      return 1;
    end
    addr = 0;
    mask = '0;
    return 0;
  endfunction
`endif

endpackage
