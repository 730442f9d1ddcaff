// Histogram counter bank

module tct_hist_bank
  import tct_pkg::*;
#(
    parameter int BINS = 256,
    parameter int INCR_W = 3,
    parameter int MAX_INCR = 4,
    parameter int INCR_GAP = 1,
    parameter int COUNT_W = COUNTER_W,
    localparam int BIN_W = (BINS > 1) ? $clog2(BINS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [   BINS-1:0][INCR_W-1:0] i_incr,
    input  logic                           i_clear,
    input  logic                           i_read,
    input  logic [  BIN_W-1:0]             i_read_bin,
    output logic                           o_read_valid,
    output logic [COUNT_W-1:0]             o_read_data
);

  // A row holds eight counts, so one read and one write of the RAM settle eight bins
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int ROWS_USED = (BINS + LANES - 1) / LANES;
  localparam int ADDR_W = (ROWS_USED > 1) ? $clog2(ROWS_USED) : 1;
  localparam int SLOTS = ROWS_USED * LANES;
  localparam int ROW_SPAN = 1 << ADDR_W;
  localparam int SLOT_SPAN = ROW_SPAN * LANES;
  localparam int ROW_BITS = LANES * COUNT_W;

  // Reads take the port first but never in two cycles running, so a row costs the sweep at most
  // the read, the RAM latency, the write, and one cycle lost to a read before each of its two
  // accesses. A pending counter holds every increment of one full sweep, with increments of one
  // bin at least INCR_GAP cycles apart.
  localparam int SWEEP_CYCLES = (RAM_READ_LATENCY + 4) * ROWS_USED;
  localparam int SWEEP_INCRS = MAX_INCR * ((SWEEP_CYCLES + INCR_GAP - 1) / INCR_GAP);
  localparam int PENDING_W = $clog2(SWEEP_INCRS + 1);
  localparam int EXTRA_W = PENDING_W + 1;

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_ISSUED,
    SWEEP_WAIT,
    SWEEP_DATA,
    SWEEP_WRITE
  } sweep_e;

  logic   [    SLOTS-1:0][PENDING_W-1:0] pending_r;
  logic   [    SLOTS-1:0][PENDING_W-1:0] pending_nxt;
  logic   [    SLOTS-1:0][   INCR_W-1:0] slot_incr;
  logic   [ROWS_USED-1:0]                written_r;
  logic   [ROWS_USED-1:0]                written_nxt;

  // Views padded to the full address range, whose extra entries read 0
  logic   [SLOT_SPAN-1:0][PENDING_W-1:0] pending_view;
  logic   [ ROW_SPAN-1:0]                written_view;

  sweep_e                                state_r;
  sweep_e                                state_nxt;
  logic   [   ADDR_W-1:0]                sweep_row_r;
  logic   [   ADDR_W-1:0]                sweep_row_nxt;
  logic   [   ADDR_W-1:0]                flight_row_r;
  logic                                  flight_written_r;
  logic   [ROWS_USED-1:0]                flight_select_r;
  logic   [    LANES-1:0][PENDING_W-1:0] flight_pending_r;
  logic   [    LANES-1:0][  COUNT_W-1:0] flight_sum_r;
  logic   [    LANES-1:0][  COUNT_W-1:0] row_base;
  logic   [    LANES-1:0][PENDING_W-1:0] row_pending;

  logic                                  capture;
  logic                                  write_back;
  logic                                  ram_en;
  logic                                  ram_we;
  logic   [   ADDR_W-1:0]                ram_addr;
  logic   [ ROW_BITS-1:0]                ram_rdata;
  logic   [    LANES-1:0][  COUNT_W-1:0] ram_lanes;

  logic   [   ADDR_W-1:0]                read_row;
  logic   [   LANE_W-1:0]                read_lane;
  logic   [  EXTRA_W-1:0]                read_extra;
  logic                                  read_in_flight;
  logic                                  read_issued_r;
  logic                                  read_wait_r;
  logic                                  data_pending_r;
  logic                                  data_written_r;
  logic   [    LANES-1:0]                data_lane_r;
  logic   [  COUNT_W-1:0]                data_word;
  logic   [  EXTRA_W-1:0]                data_extra_r;
  logic                                  result_valid_r;
  logic   [  COUNT_W-1:0]                result_r;

  assign pending_view = (SLOT_SPAN * PENDING_W)'(pending_r);
  assign written_view = ROW_SPAN'(written_r);

  // Split the read address
  assign read_row = ADDR_W'(i_read_bin >> LANE_W);
  assign read_lane = i_read_bin[LANE_W-1:0];

  // Give the port to a read first, then to the write of a swept row, then to the next sweep read.
  // The RAM stays idle in reset, when the sweep state is not yet defined.
  assign write_back = i_rst_n && state_r == SWEEP_WRITE && !i_read;
  assign capture = i_rst_n && state_r == SWEEP_IDLE && !i_read;

  always_comb begin
    ram_en   = (i_rst_n && i_read) || write_back || capture;
    ram_we   = write_back;
    ram_addr = sweep_row_r;
    if (i_read) begin
      ram_addr = read_row;
    end else if (write_back) begin
      ram_addr = flight_row_r;
    end
  end

  tct_ram_1p #(
      .DEPTH(ROWS_USED),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(flight_sum_r),
      .o_rdata(ram_rdata)
  );

  assign ram_lanes = ram_rdata;

  // Pad the increments to whole rows
  always_comb begin
    slot_incr = '0;
    for (int bin = 0; bin < BINS; bin++) begin
      slot_incr[bin] = i_incr[bin];
    end
  end

  // Move a row's pending counts into flight in the cycle in which the sweep's read returns, and
  // restart them from that cycle's increments. Taking them a cycle late keeps the read request, which arrives
  // late from the APB port, away from every pending counter. A clear drops every pending count.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending_nxt[slot] = pending_r[slot];
      if (i_clear || (state_r == SWEEP_DATA && flight_select_r[slot>>LANE_W])) begin
        pending_nxt[slot] = '0;
      end
      pending_nxt[slot] = pending_nxt[slot] + PENDING_W'(slot_incr[slot]);
    end
  end

  // Step the sweep. A clear drops the row in flight, whose counts belong before the clear.
  always_comb begin
    state_nxt = state_r;
    sweep_row_nxt = sweep_row_r;
    written_nxt = written_r;

    unique case (state_r)
      SWEEP_IDLE: begin
        if (capture) begin
          state_nxt = SWEEP_ISSUED;
          sweep_row_nxt = (sweep_row_r == ADDR_W'(ROWS_USED - 1)) ? '0 : sweep_row_r + 1'b1;
        end
      end
      SWEEP_ISSUED: state_nxt = SWEEP_WAIT;
      SWEEP_WAIT: state_nxt = SWEEP_DATA;
      SWEEP_DATA: state_nxt = SWEEP_WRITE;
      SWEEP_WRITE: begin
        if (write_back) begin
          state_nxt = SWEEP_IDLE;
          for (int row = 0; row < ROWS_USED; row++) begin
            if (flight_row_r == ADDR_W'(row)) begin
              written_nxt[row] = 1'b1;
            end
          end
        end
      end
      default: state_nxt = SWEEP_IDLE;
    endcase

    if (i_clear) begin
      state_nxt   = SWEEP_IDLE;
      written_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        pending_r[slot] <= '0;
      end
      written_r   <= '0;
      state_r     <= SWEEP_IDLE;
      sweep_row_r <= '0;
    end else begin
      pending_r   <= pending_nxt;
      written_r   <= written_nxt;
      state_r     <= state_nxt;
      sweep_row_r <= sweep_row_nxt;
    end
  end

  // Add the captured counts to the row, taken as 0 when it was not written since the clear
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      row_base[lane] = flight_written_r ? ram_lanes[lane] : '0;
    end
  end

  // Pick the row's pending counts with a one-hot select, which is ready a cycle ahead
  always_comb begin
    row_pending = '0;
    for (int row = 0; row < ROWS_USED; row++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        row_pending[lane] |= flight_select_r[row] ? pending_r[row*LANES+lane] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      flight_row_r <= sweep_row_r;
      flight_written_r <= written_view[sweep_row_r];
      for (int row = 0; row < ROWS_USED; row++) begin
        flight_select_r[row] <= sweep_row_r == ADDR_W'(row);
      end
    end
    if (state_r == SWEEP_DATA) begin
      for (int lane = 0; lane < LANES; lane++) begin
        flight_pending_r[lane] <= row_pending[lane];
        flight_sum_r[lane] <= row_base[lane] + COUNT_W'(row_pending[lane]);
      end
    end
  end

  // The count of a bin is its RAM word, its pending count and, while its row is in flight, the
  // captured count that the RAM does not hold yet
  assign read_in_flight = state_r == SWEEP_WRITE && flight_row_r == read_row;
  assign read_extra = EXTRA_W'(pending_view[i_read_bin]) + (read_in_flight ? EXTRA_W'(
      flight_pending_r[read_lane]
  ) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_issued_r  <= 1'b0;
      read_wait_r    <= 1'b0;
      data_pending_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      read_issued_r  <= i_read;
      read_wait_r    <= read_issued_r;
      data_pending_r <= read_wait_r;
      result_valid_r <= data_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      data_written_r <= written_view[read_row];
      data_lane_r <= LANES'(1) << read_lane;
      data_extra_r <= read_extra;
    end
    if (data_pending_r) begin
      result_r <= data_word + COUNTER_W'(data_extra_r);
    end
  end

  // Pick the lane with a one-hot select, to keep the RAM output to the adder short
  always_comb begin
    data_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      data_word |= (data_written_r && data_lane_r[lane]) ? ram_lanes[lane] : '0;
    end
  end

  assign o_read_valid = result_valid_r;
  assign o_read_data  = result_valid_r ? result_r : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The pending counters are sized for the sweep period and must never wrap
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pending_check
    logic [PENDING_W:0] sum;
    assign sum = {1'b0, pending_r[slot]} + (PENDING_W + 1)'(slot_incr[slot]);

    a_pending_no_wrap :
    assert property (!sum[PENDING_W]);
  end

  // Reads come from APB histogram reads, each with its wait states, so the read data registers hold
  // until the RAM returns the row
  a_read_spacing :
  assert property (i_read |=> !i_read [* RAM_READ_LATENCY]);

  a_read_in_range :
  assert property (i_read |-> {1'b0, i_read_bin} < (BIN_W + 1)'(BINS));

  a_incr_known :
  assert property (!$isunknown(i_incr));

  a_sweep_known :
  assert property (!$isunknown({state_r, sweep_row_r, i_read, i_clear}));

  // The port carries one access a cycle
  a_one_access :
  assert property ($onehot0({i_read, write_back, capture}));

  // A swept row is written within two cycles of its data
  a_write_bound :
  assert property (state_r == SWEEP_DATA && !i_clear |=> ##[0:1] write_back || i_clear);

  a_row_in_range :
  assert property (ram_en |-> {1'b0, ram_addr} < (ADDR_W + 1)'(ROWS_USED));
`endif

endmodule
