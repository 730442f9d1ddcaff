// Energy-distance bits against wide integer arithmetic

module tb_tct_pair_edist;
  import tct_pkg::*;

  localparam int LATENCY = 7;
  localparam int RANDOM_CASES = 20000;
  localparam int WIDE_W = 128;

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct {logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] pass;} expect_t;

  logic                                                     clk = 1'b0;
  sum_t    [MAX_CLUSTERS-1:0]                               energy;
  logic    [MAX_CLUSTERS-1:0][    SXY_W-1:0]                sx;
  logic    [MAX_CLUSTERS-1:0][    SXY_W-1:0]                sy;
  logic    [   NUM_PAIRS-1:0][          1:0][EDIST_F_W-1:0] factor;
  sum_t    [   NUM_PAIRS-1:0][          1:0]                threshold;
  logic                                                     use_pending;
  logic    [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][          1:0] pass;

  expect_t                                                  expected     [$];
  int                                                       passed = 0;
  int                                                       failed = 0;
  int                                                       ones = 0;
  int                                                       boundary = 0;

  tct_pair_edist u_dut (
      .i_clk        (clk),
      .i_energy     (energy),
      .i_sx         (sx),
      .i_sy         (sy),
      .i_factor     (factor),
      .i_threshold  (threshold),
      .i_use_pending(use_pending),
      .o_pass       (pass)
  );

  always #1 clk = !clk;

  // F^2 (SX^2 + SY^2) >= 2^24 (H - E)^2 E^2, or H <= E
  function automatic logic decide(input sum_t e, input logic [SXY_W-1:0] x,
                                  input logic [SXY_W-1:0] y, input logic [EDIST_F_W-1:0] f,
                                  input sum_t h);
    wide_t lhs;
    wide_t rhs;
    wide_t wx;
    wide_t wy;
    wide_t distance;
    if (h <= e) return 1'b1;
    wx = wide_t'($signed(x));
    wy = wide_t'($signed(y));
    distance = wide_t'(h) - wide_t'(e);
    lhs = wide_t'(f) * wide_t'(f) * (wx * wx + wy * wy);
    rhs = (distance * distance * wide_t'(e) * wide_t'(e)) <<< 24;
    return lhs >= rhs;
  endfunction

  // Pick a value near the largest or smallest of its width half of the time
  function automatic logic [SXY_W-1:0] pick_sum();
    case ($urandom_range(
        0, 5
    ))
      0: return {1'b1, {(SXY_W - 1) {1'b0}}} + SXY_W'($urandom_range(0, 3));
      1: return {1'b0, {(SXY_W - 1) {1'b1}}} - SXY_W'($urandom_range(0, 3));
      2: return SXY_W'($signed($urandom_range(0, 200)) - 100);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic sum_t pick_energy();
    case ($urandom_range(
        0, 3
    ))
      0: return sum_t'((1 << SUM_W) - 1 - $urandom_range(0, 3));
      1: return sum_t'($urandom_range(0, 3));
      default: return sum_t'($urandom());
    endcase
  endfunction

  // Place the cluster on the boundary of its first parameter set, or one step off it
  task automatic aim_boundary(int lane);
    logic [EDIST_F_W-1:0] f;
    sum_t e;
    sum_t h;
    f = EDIST_F_W'($urandom_range(1, (1 << EDIST_F_W) - 1));
    e = sum_t'($urandom_range(1, 4000));
    h = e + sum_t'($urandom_range(1, 4000));
    // The example of the specification: E = 100 at (30, 40) mm, F = 4 MeV/mm, H = 300
    if ($urandom_range(0, 1) == 0) begin
      f = 1024;
      e = 100;
      h = sum_t'(299 + $urandom_range(0, 2));
      sx[lane] = 48000;
      sy[lane] = 64000;
    end else begin
      // SX = 2^12 (H - E) E / F, exact when F divides it, with SY = 0
      longint numerator;
      numerator = (longint'(h) - longint'(e)) * longint'(e) * 4096;
      f = EDIST_F_W'(1 << $urandom_range(0, 12));
      sx[lane] = SXY_W'(numerator / longint'(f) + $signed($urandom_range(0, 2)) - 1);
      sy[lane] = '0;
    end
    factor[0][0] = f;
    energy[lane] = e;
    threshold[0][0] = h;
    boundary++;
  endtask

  task automatic drive(int count, bit aim);
    repeat (count) begin
      expect_t item;
      @(negedge clk);
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          factor[inst][set] = EDIST_F_W'($urandom());
          threshold[inst][set] = pick_energy();
        end
      end
      for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
        energy[lane] = pick_energy();
        sx[lane] = pick_sum();
        sy[lane] = pick_sum();
      end
      if (aim) aim_boundary($urandom_range(0, MAX_CLUSTERS - 1));
      use_pending = 1'($urandom());
      for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
        for (int inst = 0; inst < NUM_PAIRS; inst++) begin
          logic [1:0] bits;
          for (int set = 0; set < 2; set++) begin
            bits[set] =
                decide(energy[lane], sx[lane], sy[lane], factor[inst][set], threshold[inst][set]);
          end
          item.pass[lane][inst][0] = use_pending ? bits[1] : bits[0];
          item.pass[lane][inst][1] = bits[1];
          ones += int'(bits[0]) + int'(bits[1]);
        end
      end
      expected.push_back(item);
    end
  endtask

  // Compare each output LATENCY cycles after its input
  initial begin
    use_pending = 1'b0;
    $display("edist: %0d random and %0d boundary cases, latency %0d", RANDOM_CASES,
             RANDOM_CASES / 4, LATENCY);
    fork
      begin
        drive(RANDOM_CASES, 1'b0);
        drive(RANDOM_CASES / 4, 1'b1);
      end
      begin
        // The first input is set after the first rising edge, and its bits follow LATENCY edges later
        @(posedge clk);
        repeat (LATENCY) @(posedge clk);
        for (int index = 0; index < RANDOM_CASES + RANDOM_CASES / 4; index++) begin
          expect_t item;
          #0.5;
          item = expected.pop_front();
          if (pass === item.pass) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 10)
              $display("FAIL case %0d: bits %h, expected %h", index, pass, item.pass);
          end
          if (index % 5000 == 4999) $display("edist: %0d cases checked", index + 1);
          @(posedge clk);
        end
      end
    join
    $display("edist: %0d boundary cases, %0d passing bits", boundary, ones);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("edist: %0d cases failed", failed);
    $finish;
  end

endmodule
