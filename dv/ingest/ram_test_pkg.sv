// Address pool shared by the RAM wrapper checks
// The class is named for what it holds, not for the file.
package ram_test_pkg;

  // Tile edges of every macro depth, plus random addresses
  /* verilator lint_off DECLFILENAME */
  class address_pool;
    int unsigned depth;
    int unsigned hot[$];

    function new(int unsigned depth_value);
      int unsigned tile_depths[4] = '{64, 128, 256, 2048};
      depth = depth_value;
      hot.push_back(0);
      hot.push_back(depth - 1);
      foreach (tile_depths[t]) begin
        for (int unsigned k = 1; k <= 3; k++) begin
          if (k * tile_depths[t] < depth) begin
            hot.push_back(k * tile_depths[t] - 1);
            hot.push_back(k * tile_depths[t]);
          end
          if (depth > k * tile_depths[t]) hot.push_back(depth - k * tile_depths[t]);
        end
      end
      repeat (16) hot.push_back($urandom % depth);
    endfunction

    function int unsigned pick();
      if ($urandom % 4 == 0) return $urandom % depth;
      return hot[$urandom%hot.size()];
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
