// Unit testbench of vrx_cordic against double precision

// The clock starts from its declared value
/* verilator lint_off PROCASSINIT */

module tb_cordic;

  localparam DATA_W = 38;
  localparam LATENCY = 32;
  localparam SPACING = 25;
  localparam ANGLE_W = 24;
  localparam real ANGLE_ONE = 16777216.0;
  // Bounds: 2^-21 |v| + 2 on a result, and 2^-23 turn + 1/(2 min(|v|, 2^23)) turn on an angle
  localparam real MAGNITUDE_SCALE = 2097152.0;
  localparam real ANGLE_LSB = 2.0;
  localparam real ANGLE_SMALL = 8388608.0;
  localparam RANDOM_COUNT = 20000;
  localparam real TURN = 6.283185307179586;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              start = 1'b0;
  logic              vector = 1'b0;
  logic [DATA_W-1:0] in_x = '0;
  logic [DATA_W-1:0] in_y = '0;
  logic [ANGLE_W-1:0] in_angle = '0;
  logic              done;
  logic [DATA_W-1:0] out_x;
  logic [DATA_W-1:0] out_y;
  logic [ANGLE_W-1:0] out_angle;

  typedef struct {
    longint start_cycle;
    bit vector;
    longint x;
    longint y;
    int angle;
    bit exact;
  } request_t;

  request_t queue[$];
  longint cycle = 0;
  int failures = 0;
  string first_failure = "";
  int rotations = 0;
  int vectorings = 0;
  int exact_checked = 0;
  real worst_rotation = 0.0;
  real worst_angle = 0.0;
  real worst_small = 0.0;

  always #1 clk = ~clk;

  vrx_cordic #(
      .DATA_W(DATA_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .vector   (vector),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .done     (done),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_angle(out_angle)
  );

  task automatic fail(input string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("ERROR: %s", reason);
  endtask

  function automatic real magnitude(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Signed value below 2^bits in magnitude
  function automatic longint random_value(input int bits);
    longint value;
    value = {$urandom, $urandom};
    value = value & ((longint'(1) << bits) - 1);
    return ($urandom_range(0, 1) != 0) ? -value : value;
  endfunction

  function automatic request_t stamped(input request_t request, input longint start_cycle);
    request.start_cycle = start_cycle;
    return request;
  endfunction

  // Requests enter the queue at the edge that samples their start
  request_t staged;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && done) check_result();
    if (start) queue.push_back(stamped(staged, cycle));
  end

  task automatic check_result();
    request_t request;
    longint got_x;
    longint got_y;
    real exact_x;
    real exact_y;
    real length;
    real error;
    real phase;
    real got_phase;
    real limit;
    if (queue.size() == 0) begin
      fail("done without a start");
      return;
    end
    request = queue.pop_front();
    if (cycle - request.start_cycle != LATENCY) fail($sformatf("latency %0d", cycle - request.start_cycle));
    got_x = longint'($signed(out_x));
    got_y = longint'($signed(out_y));
    length = $sqrt(real'(request.x) * real'(request.x) + real'(request.y) * real'(request.y));
    if (request.vector) begin
      vectorings++;
      if (request.exact) begin
        exact_checked++;
        if (request.y == 0 && (out_angle != ((request.x < 0) ? 24'h800000 : 24'h000000) ||
                               got_x != ((request.x < 0) ? -request.x : request.x)))
          fail($sformatf("vector (%0d, 0): angle %04x, x %0d", request.x, out_angle, got_x));
      end
      error = magnitude(real'(got_x) - length);
      if (error > length / MAGNITUDE_SCALE + 2.0) fail($sformatf("vector (%0d, %0d): magnitude %0d, expected %f", request.x, request.y, got_x, length));
      if (length > 0.0) begin
        phase = $atan2(real'(request.y), real'(request.x)) / TURN * ANGLE_ONE;
        got_phase = real'(out_angle);
        error = got_phase - phase;
        while (error > ANGLE_ONE / 2.0) error = error - ANGLE_ONE;
        while (error < -ANGLE_ONE / 2.0) error = error + ANGLE_ONE;
        error = magnitude(error);
        limit = ANGLE_LSB + ANGLE_SMALL / ((length < ANGLE_SMALL) ? length : ANGLE_SMALL);
        if (length >= ANGLE_SMALL && error > worst_angle) worst_angle = error;
        if (length < ANGLE_SMALL && error > ANGLE_LSB && (error - ANGLE_LSB) * length > worst_small)
          worst_small = (error - ANGLE_LSB) * length;
        if (error > limit)
          fail($sformatf("vector (%0d, %0d): angle %06x, expected %f", request.x, request.y, out_angle, phase));
      end
    end else begin
      rotations++;
      phase = real'(request.angle) / ANGLE_ONE * TURN;
      exact_x = real'(request.x) * $cos(phase) - real'(request.y) * $sin(phase);
      exact_y = real'(request.x) * $sin(phase) + real'(request.y) * $cos(phase);
      if (request.exact) begin
        exact_checked++;
        if (real'(got_x) != $floor(exact_x + 0.5) || real'(got_y) != $floor(exact_y + 0.5))
          fail($sformatf("rotate (%0d, %0d) by %04x: (%0d, %0d), expected exactly (%f, %f)", request.x, request.y,
                         request.angle, got_x, got_y, exact_x, exact_y));
      end
      error = $sqrt((real'(got_x) - exact_x) ** 2 + (real'(got_y) - exact_y) ** 2);
      if (length > 0.0 && (error - 2.0) / length > worst_rotation) worst_rotation = (error - 2.0) / length;
      if (error > length / MAGNITUDE_SCALE + 2.0)
        fail($sformatf("rotate (%0d, %0d) by %04x: (%0d, %0d), expected (%f, %f)", request.x, request.y, request.angle,
                       got_x, got_y, exact_x, exact_y));
    end
  endtask

  task automatic issue(input bit is_vector, input longint x, input longint y, input int angle, input bit exact);
    staged.vector = is_vector;
    staged.x = x;
    staged.y = y;
    staged.angle = angle;
    staged.exact = exact;
    vector <= is_vector;
    in_x <= DATA_W'(x);
    in_y <= DATA_W'(y);
    in_angle <= ANGLE_W'(angle);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    in_x <= DATA_W'({$urandom, $urandom});
    in_y <= DATA_W'({$urandom, $urandom});
    in_angle <= ANGLE_W'($urandom);
    // The shortest spacing most of the time
    repeat (SPACING - 1 + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 30) : 0)) @(posedge clk);
  endtask

  initial begin
    int bits;
    void'($urandom(32'd2718));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Axes and quarter turns are exact when no input shift is needed
    issue(1'b1, 0, 0, 0, 1'b1);
    issue(1'b1, 12345, 0, 0, 1'b1);
    issue(1'b1, -12345, 0, 0, 1'b1);
    issue(1'b1, -(longint'(1) << 35), 0, 0, 1'b1);
    issue(1'b0, 0, 0, 'h1234, 1'b0);
    for (int q = 0; q < 4; q++) begin
      issue(1'b0, 1000, -7, q << 22, 1'b1);
      issue(1'b0, random_value(24), random_value(24), q << 22, 1'b1);
      issue(1'b0, -(longint'(1) << 24), (longint'(1) << 24) - 1, q << 22, 1'b1);
      issue(1'b0, -(longint'(1) << 31) + 1, (longint'(1) << 31) - 1, q << 22, 1'b0);
    end

    // Random vectors of every size, in both modes
    for (int i = 0; i < RANDOM_COUNT; i++) begin
      bits = $urandom_range(1, 36);
      issue(1'($urandom_range(0, 1)), random_value(bits), random_value(bits), $urandom_range(0, (1 << ANGLE_W) - 1), 1'b0);
    end
    repeat (LATENCY + 2) @(posedge clk);

    if (queue.size() != 0) fail($sformatf("%0d results missing", queue.size()));
    $display("cordic: %0d rotations, %0d vectorings, %0d exact, worst rotation error 2 + %e |v|, worst angle error %f LSB at |v| of 2^23 or more, worst excess %e LSB times |v| below",
             rotations, vectorings, exact_checked, worst_rotation, worst_angle, worst_small);
    if (failures == 0) begin
      $display("TEST PASSED cordic");
      $finish;
    end else begin
      $display("TEST FAILED cordic: %s", first_failure);
      $fatal(1);
    end
  end

endmodule
