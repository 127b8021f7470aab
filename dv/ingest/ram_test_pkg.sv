// Address pool and directed cycle plans shared by the RAM wrapper checks
// The classes are named for what they hold, not for the file.
package ram_test_pkg;

  // Steps of the one-port check, in the order they run
  typedef enum bit [2:0] {
    SP_SWEEP,
    SP_LANES,
    SP_HOLD,
    SP_BANKS,
    SP_TOP,
    SP_RANDOM
  } sp_step_e;
  localparam int SP_STEPS = 6;

  // Steps of the two-port check, in the order they run
  typedef enum bit [2:0] {
    TP_SWEEP,
    TP_NEXT,
    TP_SAME,
    TP_REWRITE,
    TP_COLUMNS,
    TP_EDGES,
    TP_HOLD,
    TP_RANDOM
  } tp_step_e;
  localparam int TP_STEPS = 8;

  // Bits of the stored word that a two-port write flips, or a fresh random word
  typedef enum bit [2:0] {
    FLIP_NONE,
    FLIP_REGISTERS,
    FLIP_MACRO,
    FLIP_BELOW_SPLIT,
    FLIP_AT_SPLIT,
    FLIP_ALL
  } flip_e;

  typedef struct {
    bit enable;
    bit write;
    int unsigned address;
    sp_step_e step;
  } sp_op_t;

  typedef struct {
    bit write;
    int unsigned write_address;
    flip_e flip;
    bit read;
    int unsigned read_address;
    tp_step_e step;
  } tp_op_t;

  /* verilator lint_off DECLFILENAME */

  // Tile edges of every macro depth, plus random addresses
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

  // Directed cycles of the one-port check. The plans are classes rather than module tasks
  // because Verilator copies module code into every shape, which made the build about five
  // times slower.
  class sp_plan;
    int unsigned depth;
    int unsigned lanes;
    int unsigned bank_words;
    int unsigned rows;
    int unsigned bank_rows;
    sp_step_e step;
    sp_op_t ops[$];

    function new(int unsigned depth_value, int unsigned lanes_value, int unsigned bank_value);
      depth = depth_value;
      lanes = lanes_value;
      bank_words = bank_value;
      rows = depth / lanes;
      bank_rows = bank_words / lanes;
    endfunction

    function bit fits();
      return depth % lanes == 0 && bank_words % lanes == 0 && bank_words < depth;
    endfunction

    // A directed address past the top would alias a real word, so it stops the test
    function void push(bit enable, bit write, int unsigned address);
      if (address >= depth) $fatal(1, "vrx_ram_sp depth %0d: directed address %0d", depth, address);
      ops.push_back('{enable, write, address, step});
    endfunction

    function void write_word(int unsigned address);
      push(1'b1, 1'b1, address);
    endfunction

    function void read_word(int unsigned address);
      push(1'b1, 1'b0, address);
    endfunction

    function void idle(int cycles);
      repeat (cycles) push(1'b0, 1'b0, 0);
    endfunction

    // Every word written upwards, then read downwards
    function void sweep();
      for (int unsigned a = 0; a < depth; a++) write_word(a);
      for (int a = int'(depth) - 1; a >= 0; a--) read_word(a);
    endfunction

    // Each lane of a row written in turn, the whole row read after every write
    function void lane_walk(int unsigned row);
      int unsigned base = row * lanes;
      for (int unsigned lane = 0; lane < lanes; lane++) begin
        write_word(base + lane);
        for (int unsigned other = 0; other < lanes; other++) read_word(base + other);
      end
    endfunction

    // Writes to the row of a read, and to the same row of the next bank, before its data is used
    function void hold_row(int unsigned row);
      int unsigned base = row * lanes;
      for (int unsigned lane = 0; lane < lanes; lane++) begin
        read_word(base + lane);
        if (lane % 2 == 0) write_word(base + lane);
        for (int unsigned other = 0; other < lanes; other++)
        if (other != lane) write_word(base + other);
        if (lane % 2 == 1) write_word(base + lane);
        write_word((base + lane + bank_words) % depth);
        idle(2);
        read_word(base + lane);
        read_word(base + (lane + 1) % lanes);
      end
    endfunction

    // Last row of one bank and first row of the next, with reads and writes alternating sides
    function void bank_edge(int unsigned boundary);
      for (int unsigned k = 0; k < 2 * lanes; k++) write_word(boundary - lanes + k);
      for (int unsigned k = 0; k < lanes; k++) begin
        read_word(boundary - 1 - k);
        read_word(boundary + k);
      end
      for (int unsigned k = 0; k < lanes; k++) begin
        read_word(boundary - 1 - k);
        write_word(boundary + k);
        read_word(boundary + k);
        write_word(boundary - 1 - k);
        idle(1);
        read_word(boundary - 1 - k);
      end
    endfunction

    // Top word, then every address bit on its own from both ends to catch aliasing
    function void top_word();
      int unsigned top = depth - 1;
      write_word(top);
      read_word(top);
      write_word(top - 1);
      idle(1);
      write_word(top);
      read_word(top - 1);
      read_word(top);

      write_word(0);
      for (int unsigned bit_value = 1; bit_value < depth; bit_value <<= 1) begin
        write_word(bit_value);
        if ((top ^ bit_value) < depth) write_word(top ^ bit_value);
      end
      write_word(top);
      read_word(0);
      for (int unsigned bit_value = 1; bit_value < depth; bit_value <<= 1) begin
        read_word(bit_value);
        if ((top ^ bit_value) < depth) read_word(top ^ bit_value);
      end
      read_word(top);
    endfunction

    function void build();
      int unsigned picked[$];

      step = SP_SWEEP;
      sweep();

      step   = SP_LANES;
      picked = '{0, 1, bank_rows - 1, bank_rows, rows - 1};
      foreach (picked[r]) lane_walk(picked[r]);

      step   = SP_HOLD;
      picked = '{0, bank_rows - 1, rows - 1, $urandom % rows};
      foreach (picked[r]) hold_row(picked[r]);

      step = SP_BANKS;
      for (int unsigned boundary = bank_words; boundary < depth; boundary += bank_words) begin
        bank_edge(boundary);
      end

      step = SP_TOP;
      top_word();
    endfunction
  endclass

  // Directed cycles of the two-port check
  class tp_plan;
    int unsigned depth;
    int unsigned bank_words;
    address_pool pool;
    tp_step_e step;
    tp_op_t ops[$];

    function new(int unsigned depth_value, int unsigned bank_value, address_pool pool_value);
      depth = depth_value;
      bank_words = bank_value;
      pool = pool_value;
    endfunction

    function bit fits();
      return bank_words < depth && depth % bank_words == 0;
    endfunction

    // A directed address past the top would alias a real word, so it stops the test
    function void push(bit write, int unsigned write_address, flip_e flip, bit read,
                       int unsigned read_address);
      if ((write && write_address >= depth) || (read && read_address >= depth))
        $fatal(
            1,
            "vrx_ram_1r1w depth %0d: directed address %0d or %0d",
            depth,
            write_address,
            read_address
        );
      ops.push_back('{write, write_address, flip, read, read_address, step});
    endfunction

    function void drive(bit write, int unsigned write_address, bit read, int unsigned read_address);
      push(write, write_address, FLIP_NONE, read, read_address);
    endfunction

    function void write_word(int unsigned address);
      drive(1'b1, address, 1'b0, 0);
    endfunction

    function void read_word(int unsigned address);
      drive(1'b0, 0, 1'b1, address);
    endfunction

    // Read idle, with random writes that may hit the word last read
    function void idle(int cycles);
      repeat (cycles) drive(1'($urandom), pool.pick(), 1'b0, 0);
    endfunction

    // Every word written upwards with a read of the word written the cycle before, then
    // downwards with a read of the word being written, then read upwards
    function void sweep();
      write_word(0);
      for (int unsigned a = 1; a < depth; a++) drive(1'b1, a, 1'b1, a - 1);
      read_word(depth - 1);
      for (int a = int'(depth) - 1; a >= 0; a--) drive(1'b1, a, 1'b1, a);
      for (int unsigned a = 0; a < depth; a++) read_word(a);
    endfunction

    // A read in the cycle after the write of its address, then held, and its neighbours
    function void next_cycle(int unsigned address);
      int unsigned other = (address + 1) % depth;
      write_word(address);
      read_word(address);
      idle(3);
      write_word(address);
      drive(1'b1, other, 1'b1, address);
      read_word(other);
      write_word(address);
      drive(1'b1, address, 1'b1, address);
      read_word(address);
      write_word(address);
      drive(1'b0, 0, 1'b0, 0);
      read_word(address);
    endfunction

    // A read and a write of one address in one cycle, then the new word
    function void same_cycle(int unsigned address);
      drive(1'b1, address, 1'b1, address);
      idle(2);
      read_word(address);
      drive(1'b1, address, 1'b1, address);
      read_word(address);
    endfunction

    // Back-to-back writes to one address with reads in between and alongside
    function void rewrite(int unsigned address);
      write_word(address);
      write_word(address);
      read_word(address);
      write_word(address);
      read_word(address);
      repeat (3) drive(1'b1, address, 1'b1, address);
      read_word(address);
      idle(2);
      read_word(address);
    endfunction

    // Words that differ from the stored one in the register column, the macro column, the bits
    // either side of the split or all bits, read alongside, after, and from another address
    function void columns(int unsigned address);
      int unsigned other = (address + depth / 2) % depth;
      flip_e flips[5] = '{FLIP_REGISTERS, FLIP_MACRO, FLIP_BELOW_SPLIT, FLIP_AT_SPLIT, FLIP_ALL};
      foreach (flips[f]) begin
        push(1'b1, address, flips[f], 1'b1, address);
        read_word(address);
        push(1'b1, address, flips[f], 1'b1, other);
        push(1'b1, address, flips[f], 1'b1, address);
        read_word(address);
        read_word(other);
      end
    endfunction

    // Two addresses written and read across each other, for bank edges, the top word and aliases
    function void edge_pair(int unsigned first, int unsigned second);
      write_word(first);
      drive(1'b1, second, 1'b1, first);
      drive(1'b1, first, 1'b1, second);
      read_word(first);
      read_word(second);
      drive(1'b1, first, 1'b1, second);
      read_word(first);
      drive(1'b1, second, 1'b0, 0);
      read_word(first);
      read_word(second);
    endfunction

    // rd_data held through idle cycles after a settled, a forwarded and a same-cycle read
    function void hold(int unsigned address);
      read_word(address);
      write_word(address);
      write_word((address + 1) % depth);
      idle(3);
      read_word(address);

      write_word(address);
      read_word(address);
      write_word(address);
      idle(4);
      read_word(address);

      drive(1'b1, address, 1'b1, address);
      idle(4);
      read_word(address);
    endfunction

    function void build();
      int unsigned top = depth - 1;
      int unsigned targets[$] = '{0, 1, bank_words - 1, bank_words, top - 1, top, $urandom % depth};

      step = TP_SWEEP;
      sweep();

      step = TP_NEXT;
      foreach (targets[t]) next_cycle(targets[t]);

      step = TP_SAME;
      foreach (targets[t]) same_cycle(targets[t]);

      step = TP_REWRITE;
      foreach (targets[t]) rewrite(targets[t]);

      step = TP_COLUMNS;
      foreach (targets[t]) columns(targets[t]);

      step = TP_EDGES;
      for (int unsigned boundary = bank_words; boundary < depth; boundary += bank_words) begin
        edge_pair(boundary - 1, boundary);
      end
      edge_pair(top, top - 1);
      edge_pair(top, 0);
      for (int unsigned bit_value = 1; bit_value < depth; bit_value <<= 1) begin
        edge_pair(0, bit_value);
        edge_pair(top, top ^ bit_value);
      end

      step = TP_HOLD;
      foreach (targets[t]) hold(targets[t]);
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
