// Readout record gather

module tct_readout_gather
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Releases, for the arrival checks
    input logic   i_rel_valid,
    input frame_t i_rel_frame,

    // Cluster and position records, one half-frame a cycle
    input logic                       i_cluster_valid,
    input frame_t                     i_cluster_frame,
    input logic                       i_cluster_top,
    input logic    [MAX_CLUSTERS-1:0] i_cluster_rec_valid,
    input record_t [MAX_CLUSTERS-1:0] i_cluster_rec,
    input record_t [MAX_CLUSTERS-1:0] i_position_rec,
    input record_t [MAX_CLUSTERS-1:0] i_polar_rec,

    // Singles records, one half-frame a cycle
    input logic                      i_single_valid,
    input frame_t                    i_single_frame,
    input logic                      i_single_top,
    input logic    [NUM_SINGLES-1:0] i_single_fire,
    input record_t [NUM_SINGLES-1:0] i_single_rec,

    // Pair records, one frame a cycle
    input logic                    i_pair_valid,
    input frame_t                  i_pair_frame,
    input logic    [NUM_PAIRS-1:0] i_pair_fire,
    input record_t [NUM_PAIRS-1:0] i_pair_rec,

    // Multiplicity and calibration records, one frame a cycle
    input logic        i_mc_valid,
    input frame_t      i_mc_frame,
    input logic        i_mult_fire,
    input record_t     i_mult_rec,
    input calib_fire_t i_calib_fire,
    input record_t     i_calib_rec,

    // Frame request and its records RAM_READ_LATENCY + 2 cycles later
    input  logic                      i_read_valid,
    input  frame_t                    i_read_frame,
    output logic                      o_frame_valid,
    output frame_t                    o_frame,
    output logic                      o_frame_present,
    output logic                      o_frame_released,
    output logic    [FRAME_WORDS-1:0] o_word_valid,
    output record_t [FRAME_WORDS-1:0] o_word
);

  // One bit per recent frame, enough for the largest skip of a lowered ALIGN_DELAY
  localparam int RELEASED_FRAMES = 256;
  localparam int RELEASED_W = $clog2(RELEASED_FRAMES);
  localparam int GATHER_DEPTH = 2 * GATHER_SLOTS;
  localparam int GATHER_MACRO_DEPTH = 64;

  typedef struct packed {
    frame_t                     frame;
    logic [MAX_CLUSTERS-1:0]    valid;
    record_t [MAX_CLUSTERS-1:0] cluster;
    record_t [MAX_CLUSTERS-1:0] position;
    record_t [MAX_CLUSTERS-1:0] polar;
  } cluster_entry_t;

  typedef struct packed {
    frame_t                    frame;
    logic [NUM_SINGLES-1:0]    fire;
    record_t [NUM_SINGLES-1:0] rec;
  } single_entry_t;

  typedef struct packed {
    frame_t                  frame;
    logic [NUM_PAIRS-1:0]    fire;
    record_t [NUM_PAIRS-1:0] rec;
  } pair_entry_t;

  typedef struct packed {
    frame_t  frame;
    logic    mult_fire;
    logic    calib_fire;
    record_t mult;
    record_t calib;
  } mc_entry_t;

  cluster_entry_t                        cluster_wdata;
  cluster_entry_t                        cluster_rdata;
  single_entry_t                         single_wdata;
  single_entry_t                         single_rdata;
  pair_entry_t                           pair_wdata;
  pair_entry_t                           pair_rdata;
  mc_entry_t                             mc_wdata;
  mc_entry_t                             mc_rdata;
  logic           [   GATHER_ADDR_W-1:0] cluster_waddr;
  logic           [   GATHER_ADDR_W-1:0] single_waddr;
  logic           [   GATHER_ADDR_W-1:0] read_addr;
  logic           [   GATHER_SLOT_W-1:0] pair_waddr;
  logic           [   GATHER_SLOT_W-1:0] mc_waddr;
  logic           [   GATHER_SLOT_W-1:0] frame_addr;
  logic           [    GATHER_DEPTH-1:0] cluster_written_r;
  logic           [    GATHER_DEPTH-1:0] single_written_r;
  logic           [    GATHER_SLOTS-1:0] pair_written_r;
  logic           [    GATHER_SLOTS-1:0] mc_written_r;
  logic                                  read_top_r;
  frame_t                                read_frame_r;
  logic                                  read_pair_written_r;
  logic                                  read_mc_written_r;
  logic           [RAM_READ_LATENCY-1:0] return_top_r;
  logic           [RAM_READ_LATENCY-1:0] return_bottom_r;
  frame_t         [RAM_READ_LATENCY-1:0] return_frame_r;
  logic           [RAM_READ_LATENCY-1:0] return_cluster_written_r;
  logic           [RAM_READ_LATENCY-1:0] return_single_written_r;
  logic           [RAM_READ_LATENCY-1:0] return_pair_written_r;
  logic           [RAM_READ_LATENCY-1:0] return_mc_written_r;
  logic           [RAM_READ_LATENCY-1:0] return_released_r;
  logic                                  top_return;
  logic                                  bottom_return;
  frame_t                                return_frame;
  logic                                  top_cluster_match_r;
  logic           [    MAX_CLUSTERS-1:0] top_cluster_valid_r;
  record_t        [    MAX_CLUSTERS-1:0] top_cluster_rec_r;
  record_t        [    MAX_CLUSTERS-1:0] top_position_rec_r;
  record_t        [    MAX_CLUSTERS-1:0] top_polar_rec_r;
  logic           [     NUM_SINGLES-1:0] top_single_fire_r;
  record_t        [     NUM_SINGLES-1:0] top_single_rec_r;
  logic                                  cluster_match;
  logic                                  single_match;
  logic                                  pair_match;
  logic                                  mc_match;
  logic           [     FRAME_WORDS-1:0] word_valid_nxt;
  record_t        [     FRAME_WORDS-1:0] word_nxt;
  logic                                  frame_valid_r;
  frame_t                                frame_r;
  logic                                  frame_present_r;
  logic                                  frame_released_r;
  logic                                  read_released_r;
  logic           [ RELEASED_FRAMES-1:0] released_map_r;
  logic           [ RELEASED_FRAMES-1:0] skipped;
  logic                                  rel_seen_r;
  frame_t                                rel_prev_r;
  logic           [      RELEASED_W-1:0] skip_first;
  logic           [      RELEASED_W-1:0] skip_count;
  logic           [     FRAME_WORDS-1:0] word_valid_r;
  record_t        [     FRAME_WORDS-1:0] word_r;

  // Write each half-frame or frame into the slot of its frame
  assign cluster_waddr = {i_cluster_frame[GATHER_SLOT_W-1:0], i_cluster_top};
  assign single_waddr = {i_single_frame[GATHER_SLOT_W-1:0], i_single_top};
  assign pair_waddr = i_pair_frame[GATHER_SLOT_W-1:0];
  assign mc_waddr = i_mc_frame[GATHER_SLOT_W-1:0];
  assign cluster_wdata = '{
          frame: i_cluster_frame,
          valid: i_cluster_rec_valid,
          cluster: i_cluster_rec,
          position: i_position_rec,
          polar: i_polar_rec
      };
  assign single_wdata = '{frame: i_single_frame, fire: i_single_fire, rec: i_single_rec};
  assign pair_wdata = '{frame: i_pair_frame, fire: i_pair_fire, rec: i_pair_rec};
  assign mc_wdata = '{
          frame: i_mc_frame,
          mult_fire: i_mult_fire,
          calib_fire: |i_calib_fire,
          mult: i_mult_rec,
          calib: i_calib_rec
      };

  // Read the top half with the frame records, then the bottom half
  assign read_addr = i_read_valid ? {i_read_frame[GATHER_SLOT_W-1:0], 1'b1} :
      {read_frame_r[GATHER_SLOT_W-1:0], 1'b0};
  assign frame_addr = i_read_frame[GATHER_SLOT_W-1:0];

  // Build the cluster and singles stores from 64-deep register files. The router left thousands of
  // spacing faults between the pins of the 128-deep ones and the supply straps beside them.
  tct_ram_1r1w #(
      .DEPTH(GATHER_DEPTH),
      .MAX_MACRO_DEPTH(GATHER_MACRO_DEPTH),
      .WIDTH($bits(cluster_entry_t))
  ) u_cluster_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_cluster_valid),
      .i_waddr(cluster_waddr),
      .i_wdata(cluster_wdata),
      .i_re   (i_read_valid || read_top_r),
      .i_raddr(read_addr),
      .o_rdata(cluster_rdata)
  );

  tct_ram_1r1w #(
      .DEPTH(GATHER_DEPTH),
      .MAX_MACRO_DEPTH(GATHER_MACRO_DEPTH),
      .WIDTH($bits(single_entry_t))
  ) u_single_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_single_valid),
      .i_waddr(single_waddr),
      .i_wdata(single_wdata),
      .i_re   (i_read_valid || read_top_r),
      .i_raddr(read_addr),
      .o_rdata(single_rdata)
  );

  tct_ram_1r1w #(
      .DEPTH(GATHER_SLOTS),
      .WIDTH($bits(pair_entry_t))
  ) u_pair_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_pair_valid),
      .i_waddr(pair_waddr),
      .i_wdata(pair_wdata),
      .i_re   (i_read_valid),
      .i_raddr(frame_addr),
      .o_rdata(pair_rdata)
  );

  tct_ram_1r1w #(
      .DEPTH(GATHER_SLOTS),
      .WIDTH($bits(mc_entry_t))
  ) u_mc_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_mc_valid),
      .i_waddr(mc_waddr),
      .i_wdata(mc_wdata),
      .i_re   (i_read_valid),
      .i_raddr(frame_addr),
      .o_rdata(mc_rdata)
  );

  // Mark entries written since reset, so that stale contents never match a tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cluster_written_r <= '0;
      single_written_r  <= '0;
      pair_written_r    <= '0;
      mc_written_r      <= '0;
    end else begin
      if (i_cluster_valid) begin
        cluster_written_r[cluster_waddr] <= 1'b1;
      end
      if (i_single_valid) begin
        single_written_r[single_waddr] <= 1'b1;
      end
      if (i_pair_valid) begin
        pair_written_r[pair_waddr] <= 1'b1;
      end
      if (i_mc_valid) begin
        mc_written_r[mc_waddr] <= 1'b1;
      end
    end
  end

  // Mark each frame at its release and clear the frames that a release skips, so that a frame
  // never released is never written, even where its bit was set a lap earlier
  always_comb begin
    skip_first = RELEASED_W'(rel_prev_r) + 1'b1;
    skip_count = RELEASED_W'(i_rel_frame - rel_prev_r - 1'b1);
    for (int slot = 0; slot < RELEASED_FRAMES; slot++) begin
      skipped[slot] = rel_seen_r && ((RELEASED_W'(slot) - skip_first) < skip_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_map_r <= '0;
      rel_seen_r <= 1'b0;
      rel_prev_r <= '0;
    end else if (i_rel_valid) begin
      released_map_r <= released_map_r & ~skipped;
      released_map_r[i_rel_frame[RELEASED_W-1:0]] <= 1'b1;
      rel_seen_r <= 1'b1;
      rel_prev_r <= i_rel_frame;
    end
  end

  // Track the two reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_top_r <= 1'b0;
      return_top_r <= '0;
      return_bottom_r <= '0;
    end else begin
      read_top_r <= i_read_valid;
      return_top_r <= {return_top_r[RAM_READ_LATENCY-2:0], i_read_valid};
      return_bottom_r <= {return_bottom_r[RAM_READ_LATENCY-2:0], read_top_r};
    end
  end

  // The pair and multiplicity entries are read with the top half and hold until the next read
  // returns
  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      read_frame_r <= i_read_frame;
      // Leave out a frame that the release of this cycle skips, whose bit clears only at the edge
      read_released_r <= released_map_r[i_read_frame[RELEASED_W-1:0]] &&
          !(i_rel_valid && skipped[i_read_frame[RELEASED_W-1:0]]);
      read_pair_written_r <= pair_written_r[frame_addr];
      read_mc_written_r <= mc_written_r[frame_addr];
    end
  end

  // Carry the tags of each read to its data. The written bits are taken in the cycle of the read,
  // because the read does not see a write of that cycle.
  always_ff @(posedge i_clk) begin
    return_frame_r <= {
      return_frame_r[RAM_READ_LATENCY-2:0], i_read_valid ? i_read_frame : read_frame_r
    };
    return_cluster_written_r <= {
      return_cluster_written_r[RAM_READ_LATENCY-2:0], cluster_written_r[read_addr]
    };
    return_single_written_r <= {
      return_single_written_r[RAM_READ_LATENCY-2:0], single_written_r[read_addr]
    };
    return_pair_written_r <= {return_pair_written_r[RAM_READ_LATENCY-2:0], read_pair_written_r};
    return_mc_written_r <= {return_mc_written_r[RAM_READ_LATENCY-2:0], read_mc_written_r};
    return_released_r <= {return_released_r[RAM_READ_LATENCY-2:0], read_released_r};
  end

  assign top_return = return_top_r[RAM_READ_LATENCY-1];
  assign bottom_return = return_bottom_r[RAM_READ_LATENCY-1];
  assign return_frame = return_frame_r[RAM_READ_LATENCY-1];

  // Match the tags of the entries just returned. The pair and multiplicity tags are taken with the
  // bottom half, which is when they are used.
  assign cluster_match = return_cluster_written_r[RAM_READ_LATENCY-1] &&
      (cluster_rdata.frame == return_frame);
  assign single_match = return_single_written_r[RAM_READ_LATENCY-1] &&
      (single_rdata.frame == return_frame);
  assign pair_match = return_pair_written_r[RAM_READ_LATENCY-1] &&
      (pair_rdata.frame == return_frame);
  assign mc_match = return_mc_written_r[RAM_READ_LATENCY-1] && (mc_rdata.frame == return_frame);

  // Hold the top half
  always_ff @(posedge i_clk) begin
    if (top_return) begin
      top_cluster_match_r <= cluster_match;
      top_cluster_valid_r <= cluster_match ? cluster_rdata.valid : '0;
      top_cluster_rec_r <= cluster_rdata.cluster;
      top_position_rec_r <= cluster_rdata.position;
      top_polar_rec_r <= cluster_rdata.polar;
      top_single_fire_r <= single_match ? single_rdata.fire : '0;
      top_single_rec_r <= single_rdata.rec;
    end
  end

  // Place the records in ring order
  always_comb begin
    word_valid_nxt = '0;
    word_nxt = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      for (int word = 0; word < CLUSTER_WORDS; word++) begin
        word_valid_nxt[CLUSTER_WORDS*slot+word] = top_cluster_valid_r[slot];
        word_valid_nxt[HALF_WORDS+CLUSTER_WORDS*slot+word] =
            cluster_match && cluster_rdata.valid[slot];
      end
      word_nxt[CLUSTER_WORDS*slot] = top_cluster_rec_r[slot];
      word_nxt[CLUSTER_WORDS*slot+1] = top_position_rec_r[slot];
      word_nxt[CLUSTER_WORDS*slot+2] = top_polar_rec_r[slot];
      word_nxt[HALF_WORDS+CLUSTER_WORDS*slot] = cluster_rdata.cluster[slot];
      word_nxt[HALF_WORDS+CLUSTER_WORDS*slot+1] = cluster_rdata.position[slot];
      word_nxt[HALF_WORDS+CLUSTER_WORDS*slot+2] = cluster_rdata.polar[slot];
    end
    for (int unit = 0; unit < NUM_SINGLES; unit++) begin
      word_valid_nxt[SINGLE_BASE+2*unit] = top_single_fire_r[unit];
      word_nxt[SINGLE_BASE+2*unit] = top_single_rec_r[unit];
      word_valid_nxt[SINGLE_BASE+2*unit+1] = single_match && single_rdata.fire[unit];
      word_nxt[SINGLE_BASE+2*unit+1] = single_rdata.rec[unit];
    end
    for (int unit = 0; unit < NUM_PAIRS; unit++) begin
      word_valid_nxt[PAIR_BASE+unit] = pair_match && pair_rdata.fire[unit];
      word_nxt[PAIR_BASE+unit] = pair_rdata.rec[unit];
    end
    word_valid_nxt[MULT_SLOT] = mc_match && mc_rdata.mult_fire;
    word_nxt[MULT_SLOT] = mc_rdata.mult;
    word_valid_nxt[CALIB_SLOT] = mc_match && mc_rdata.calib_fire;
    word_nxt[CALIB_SLOT] = mc_rdata.calib;
  end

  // Register the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= 1'b0;
    end else begin
      frame_valid_r <= bottom_return;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bottom_return) begin
      frame_r <= return_frame;
      frame_present_r <= top_cluster_match_r || cluster_match;
      frame_released_r <= return_released_r[RAM_READ_LATENCY-1];
      word_valid_r <= word_valid_nxt;
      word_r <= word_nxt;
    end
  end

  assign o_frame_valid = frame_valid_r;
  assign o_frame = frame_r;
  assign o_frame_present = frame_present_r;
  assign o_frame_released = frame_released_r;
  assign o_word_valid = word_valid_r;
  assign o_word = word_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Releases since reset, the last release jump, and the last frame seen on each stream
  logic         released_r;
  frame_t       rel_last_r;
  logic         jumped_r;
  frame_t       jump_from_r;
  frame_t       jump_to_r;
  logic   [1:0] cluster_seen_r;
  frame_t [1:0] cluster_last_r;
  logic   [1:0] single_seen_r;
  frame_t [1:0] single_last_r;
  logic         pair_seen_r;
  frame_t       pair_last_r;
  logic         mc_seen_r;
  frame_t       mc_last_r;
  frame_t       rel_lag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
      jumped_r <= 1'b0;
      cluster_seen_r <= '0;
      single_seen_r <= '0;
      pair_seen_r <= 1'b0;
      mc_seen_r <= 1'b0;
    end else begin
      if (i_rel_valid) begin
        released_r <= 1'b1;
        rel_last_r <= i_rel_frame;
      end
      if (i_rel_valid && released_r && (rel_lag != FRAME_W'(1))) begin
        jumped_r <= 1'b1;
        jump_from_r <= rel_last_r;
        jump_to_r <= i_rel_frame;
      end
      if (i_cluster_valid) begin
        cluster_seen_r[i_cluster_top] <= 1'b1;
        cluster_last_r[i_cluster_top] <= i_cluster_frame;
      end
      if (i_single_valid) begin
        single_seen_r[i_single_top] <= 1'b1;
        single_last_r[i_single_top] <= i_single_frame;
      end
      if (i_pair_valid) begin
        pair_seen_r <= 1'b1;
        pair_last_r <= i_pair_frame;
      end
      if (i_mc_valid) begin
        mc_seen_r <= 1'b1;
        mc_last_r <= i_mc_frame;
      end
    end
  end

  // Frame F arrives no later than in the cycle of the release of F + WORD_READY_FRAMES - 1. A
  // lowered ALIGN_DELAY brings that release forward for the frames evaluated before the jump, whose
  // read then waits until T_F + 60 instead. The state goes in as arguments, which are sampled.
  function automatic logic on_time(input frame_t frame, input logic released, input frame_t last,
                                   input logic jumped, input frame_t from, input frame_t to);
    frame_t lag;
    frame_t past_from;
    frame_t before_eval;
    lag = last - frame;
    past_from = frame + FRAME_W'(WORD_READY_FRAMES - 1) - from;
    before_eval = to - FRAME_W'(EVAL_OFFSET) - frame;
    return released && (lag[FRAME_W-1] || (lag < FRAME_W'(WORD_READY_FRAMES - 1)) ||
        (jumped && !past_from[FRAME_W-1] && (past_from != '0) && !before_eval[FRAME_W-1] &&
        (before_eval != '0)));
  endfunction

  // A stream moves on by at least one frame
  function automatic logic frame_after(input frame_t frame, input frame_t last);
    frame_t step;
    step = frame - last;
    return !step[FRAME_W-1] && (step != '0);
  endfunction

  assign rel_lag = i_rel_frame - rel_last_r;

  a_cluster_on_time :
  assert property (i_cluster_valid |-> on_time(
      i_cluster_frame, released_r, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_single_on_time :
  assert property (i_single_valid |-> on_time(
      i_single_frame, released_r, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_pair_on_time :
  assert property (i_pair_valid |-> on_time(
      i_pair_frame, released_r, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_mc_on_time :
  assert property (i_mc_valid |-> on_time(
      i_mc_frame, released_r, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  // Once per frame and half
  a_cluster_once :
  assert property (i_cluster_valid && cluster_seen_r[i_cluster_top] |-> frame_after(
      i_cluster_frame, cluster_last_r[i_cluster_top]
  ));

  a_single_once :
  assert property (i_single_valid && single_seen_r[i_single_top] |-> frame_after(
      i_single_frame, single_last_r[i_single_top]
  ));

  a_pair_once :
  assert property (i_pair_valid && pair_seen_r |-> frame_after(i_pair_frame, pair_last_r));

  a_mc_once :
  assert property (i_mc_valid && mc_seen_r |-> frame_after(i_mc_frame, mc_last_r));

  // Releases move forward
  a_release_order :
  assert property (i_rel_valid && released_r |-> !rel_lag[FRAME_W-1] && (rel_lag != '0));

  // Requests come at most every other cycle
  a_read_spacing :
  assert property (i_read_valid |=> !i_read_valid);

  // Records are packed from slot 0
  a_cluster_packed :
  assert property (i_cluster_valid |->
      ((i_cluster_rec_valid & (i_cluster_rec_valid + 1'b1)) == '0));

  a_pair_known :
  assert property (i_pair_valid |-> !$isunknown(i_pair_fire));

  a_mc_known :
  assert property (i_mc_valid |-> !$isunknown({i_mult_fire, i_calib_fire}));

  a_inputs_known :
  assert property (!$isunknown(
      {i_cluster_valid, i_single_valid, i_pair_valid, i_mc_valid, i_read_valid}
  ));
`endif

endmodule
