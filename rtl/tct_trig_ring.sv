// Trigger word ring

module tct_trig_ring
  import tct_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_phase,
    input  frame_t                 i_frame,
    input  logic                   i_synced,
    input  logic                   i_commit_pending,
    input  frame_t                 i_commit_frame,
    input  logic                   i_switched,
    input  logic   [LATENCY_W-1:0] i_new_latency,
    input  logic   [LATENCY_W-1:0] i_latency,
    input  logic   [LATENCY_W-1:0] i_latency_prev,
    input  frame_t                 i_latency_frame,
    input  logic                   i_fin_valid,
    input  logic                   i_fin_late,
    input  frame_t                 i_fin_frame,
    input  logic   [TRIG_BITS-1:0] i_fin_word,
    output logic                   o_load,
    output frame_t                 o_load_frame,
    output logic                   o_bypass_hit,
    output logic                   o_queue_hit,
    output logic   [TRIG_BITS-1:0] o_queue_word,
    output logic   [TRIG_BITS-1:0] o_ring_word
);

  localparam int RING_W = (TRIG_RING_FRAMES > 1) ? $clog2(TRIG_RING_FRAMES) : 1;
  localparam int TAG_W = FRAME_W - RING_W;
  localparam int ENTRY_W = TAG_W + TRIG_BITS;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction

  // Write queue
  logic                          fin_write;
  logic                          queue_push;
  logic                          queue_pop;
  frame_t                        queue_frame_r     [QUEUE_DEPTH];
  logic   [       TRIG_BITS-1:0] queue_word_r      [QUEUE_DEPTH];
  logic   [     QUEUE_DEPTH-1:0] queue_valid_r;
  logic   [         QUEUE_W-1:0] queue_head_r;
  logic   [         QUEUE_W-1:0] queue_tail_r;
  logic                          queue_hit;
  logic   [       TRIG_BITS-1:0] queue_hit_word;

  // Ring
  logic                          ring_we;
  frame_t                        ring_wframe;
  logic   [       TRIG_BITS-1:0] ring_wword;
  logic                          ring_re;
  logic   [          RING_W-1:0] ring_raddr;
  logic   [         ENTRY_W-1:0] ring_rdata;
  logic   [TRIG_RING_FRAMES-1:0] ring_written_r;

  // Read scheduling
  logic   [       LATENCY_W-1:0] read_latency;
  logic   [       LATENCY_W-1:0] read_latency_prev;
  logic                          read_pending;
  frame_t                        read_first_frame;
  frame_t                        read_new;
  frame_t                        read_old;
  logic                          read_is_new;
  logic                          read_new_reached;
  logic                          latency_settled_r;
  frame_t                        read_frame;
  logic                          read_pending_r;
  frame_t                        read_frame_r;
  logic                          read_written_r;
  logic                          bypass_hit;
  logic                          ring_hit;
  logic                          ontime_load;
  logic                          sent_any_r;
  frame_t                        sent_last_r;

  // Write on-time words in phase 1, because phase 0 reads. A word finalized in phase 0, which only
  // happens while the finalize pointer catches up after a lowered ALIGN_DELAY, waits in a queue for
  // a free phase 1, and a read looks it up there.
  assign fin_write = i_fin_valid && !i_fin_late;
  assign queue_push = fin_write && !i_phase;
  assign queue_pop = queue_valid_r[queue_head_r] && i_phase && !fin_write;
  assign ring_we = i_phase && (fin_write || queue_valid_r[queue_head_r]);
  assign ring_wframe = fin_write ? i_fin_frame : queue_frame_r[queue_head_r];
  assign ring_wword = fin_write ? i_fin_word : queue_word_r[queue_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
    end else begin
      if (queue_push) begin
        queue_valid_r[queue_tail_r] <= 1'b1;
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (queue_pop) begin
        queue_valid_r[queue_head_r] <= 1'b0;
        queue_head_r <= queue_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_frame_r[queue_tail_r] <= i_fin_frame;
      queue_word_r[queue_tail_r]  <= i_fin_word;
    end
  end

  // Find the frame read in the last phase 0 among the queued words. A word queued in that phase 0
  // is in the queue by now, and one that left it was written into the ring before the read.
  always_comb begin
    queue_hit = 1'b0;
    queue_hit_word = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid_r[entry] && (queue_frame_r[entry] == read_frame_r)) begin
        queue_hit = 1'b1;
        queue_hit_word = queue_word_r[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < TRIG_RING_FRAMES; slot++) begin
        ring_written_r[slot] <= 1'b0;
      end
    end else if (ring_we) begin
      ring_written_r[ring_wframe[RING_W-1:0]] <= 1'b1;
    end
  end

  // Pick the frame due in the next phase 0, under the latency of its own frame. The pending
  // latency already counts before the switch, so that a lowered latency takes over at counter
  // frame C + LATENCY whatever the finalize timing.
  assign read_pending = i_commit_pending && !i_switched;
  assign read_latency = read_pending ? i_new_latency : i_latency;
  assign read_latency_prev = read_pending ? i_latency : i_latency_prev;
  assign read_first_frame = read_pending ? i_commit_frame : i_latency_frame;
  assign read_new = i_frame + FRAME_W'(1) - FRAME_W'(read_latency);
  assign read_old = i_frame + FRAME_W'(1) - FRAME_W'(read_latency_prev);
  assign read_new_reached = frame_reached(read_new, read_first_frame);
  assign read_is_new = (latency_settled_r && !read_pending) || read_new_reached;
  assign read_frame = read_is_new ? read_new : read_old;
  assign ring_re = i_synced && !i_phase && (read_is_new || !frame_reached(
      read_old, read_first_frame
  ));
  assign ring_raddr = read_frame[RING_W-1:0];

  tct_ram_1p #(
      .DEPTH(TRIG_RING_FRAMES),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_en   (ring_we || ring_re),
      .i_we   (ring_we),
      .i_addr (ring_we ? ring_wframe[RING_W-1:0] : ring_raddr),
      .i_wdata({ring_wframe[FRAME_W-1:RING_W], ring_wword}),
      .o_rdata(ring_rdata)
  );

  // Hold the new latency once its first frame is read, because the frame comparison with C wraps
  // after 2^15 frames and would fall back to the old latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_settled_r <= 1'b1;
    end else if (read_pending) begin
      latency_settled_r <= 1'b0;
    end else if (i_synced && !i_phase && read_new_reached) begin
      latency_settled_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_written_r <= 1'b0;
    end else begin
      read_pending_r <= ring_re;
      read_written_r <= ring_re && ring_written_r[ring_raddr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_re) begin
      read_frame_r <= read_frame;
    end
  end

  // Take a word finalized one cycle before its read from the finalize register, because the ring
  // returns the old entry for a read in its write cycle
  assign bypass_hit = i_fin_valid && !i_fin_late && (i_fin_frame == read_frame_r);
  assign ring_hit = read_written_r && (ring_rdata[ENTRY_W-1:TRIG_BITS] ==
      read_frame_r[FRAME_W-1:RING_W]);
  assign ontime_load = read_pending_r && (bypass_hit || queue_hit || ring_hit) &&
      (!sent_any_r || frame_after(
      read_frame_r, sent_last_r
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_any_r  <= 1'b0;
      sent_last_r <= '0;
    end else if (ontime_load) begin
      sent_any_r  <= 1'b1;
      sent_last_r <= read_frame_r;
    end
  end

  // Outputs
  assign o_load = ontime_load;
  assign o_load_frame = read_frame_r;
  assign o_bypass_hit = bypass_hit;
  assign o_queue_hit = queue_hit;
  assign o_queue_word = queue_hit_word;
  assign o_ring_word = ring_rdata[TRIG_BITS-1:0];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The ring has one port, and the queue never fills
  a_ring_one_access :
  assert property (!(ring_we && ring_re));

  a_queue_room :
  assert property (queue_push |-> !queue_valid_r[queue_tail_r]);

  // A frame is queued at most once, and an on-time read finds it in one place only
  a_queue_one_source :
  assert property (read_pending_r |-> !(queue_hit && (bypass_hit || ring_hit)));
`endif

endmodule
