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
  localparam int READ_AHEAD = 2;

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
  logic                          read_steady;
  frame_t                        read_first_frame;
  frame_t                        read_new;
  frame_t                        read_old;
  logic                          read_is_new;
  logic                          read_new_reached;
  logic                          latency_settled_r;
  frame_t                        read_frame;
  frame_t                        check_new;
  frame_t                        check_old;
  logic                          check_is_new;
  frame_t                        check_frame;
  logic                          check_due;
  logic                          read_still_due;

  // Reads in flight
  logic                          read_issued_r;
  logic                          read_wait_r;
  logic                          read_pending_r;
  frame_t                        read_frame_r;
  logic                          read_written_r;
  frame_t                        load_frame_r;
  logic                          load_written_r;
  logic                          passed_hit_r;
  logic   [       TRIG_BITS-1:0] passed_word_r;

  // On-time load
  logic                          bypass_hit;
  logic                          array_hit;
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

  // Find the frame being loaded among the queued words. A word queued up to the phase 0 before
  // the load is in the queue by now, and one that left it was written into the ring before the
  // read or in the phase 1 right after it, which the passed-write register keeps.
  always_comb begin
    queue_hit = 1'b0;
    queue_hit_word = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid_r[entry] && (queue_frame_r[entry] == load_frame_r)) begin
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

  // Pick the frame that is due two frames ahead, under the latency of its own frame, because the
  // ring returns its data in the third cycle. The pending latency already counts before the
  // switch, so that a lowered latency takes over at counter frame C + LATENCY whatever the
  // finalize timing.
  assign read_pending = i_commit_pending && !i_switched;
  assign read_steady = latency_settled_r && !read_pending;
  assign read_latency = read_pending ? i_new_latency : i_latency;
  assign read_latency_prev = read_pending ? i_latency : i_latency_prev;
  assign read_first_frame = read_pending ? i_commit_frame : i_latency_frame;
  assign read_new = i_frame + FRAME_W'(READ_AHEAD) - FRAME_W'(read_latency);
  assign read_old = i_frame + FRAME_W'(READ_AHEAD) - FRAME_W'(read_latency_prev);
  assign read_new_reached = frame_reached(read_new, read_first_frame);
  assign read_is_new = read_steady || read_new_reached;
  assign read_frame = read_is_new ? read_new : read_old;
  assign ring_re = i_synced && !i_phase && (read_is_new || !frame_reached(
      read_old, read_first_frame
  ));
  assign ring_raddr = read_frame[RING_W-1:0];

  // Pick the frame again one frame later and drop the read when it differs. Only a commit requested
  // in between changes the pick, and then the frame due under the new latency has no word yet.
  assign check_new = read_new - FRAME_W'(1);
  assign check_old = read_old - FRAME_W'(1);
  assign check_is_new = read_steady || frame_reached(check_new, read_first_frame);
  assign check_frame = check_is_new ? check_new : check_old;
  assign check_due = check_is_new || !frame_reached(check_old, read_first_frame);
  assign read_still_due = check_due && (check_frame == read_frame_r);

  tct_ram_1p #(
      .DEPTH(TRIG_RING_FRAMES),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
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

  // Follow each read to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_issued_r  <= 1'b0;
      read_wait_r    <= 1'b0;
      read_pending_r <= 1'b0;
      read_written_r <= 1'b0;
      load_written_r <= 1'b0;
      passed_hit_r   <= 1'b0;
    end else begin
      read_issued_r  <= ring_re;
      read_wait_r    <= read_issued_r;
      read_pending_r <= read_wait_r && read_still_due;
      if (ring_re) begin
        read_written_r <= ring_written_r[ring_raddr];
      end
      if (read_wait_r) begin
        load_written_r <= read_written_r;
      end
      if (read_issued_r) begin
        passed_hit_r <= ring_we && (ring_wframe == read_frame_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_re) begin
      read_frame_r <= read_frame;
    end
    if (read_wait_r) begin
      load_frame_r <= read_frame_r;
    end
    if (read_issued_r) begin
      passed_word_r <= ring_wword;
    end
  end

  // Take a word finalized in the load cycle from the finalize register, because it is written
  // only then. A word written in the phase 1 after the read comes from the passed-write register.
  assign bypass_hit = i_fin_valid && !i_fin_late && (i_fin_frame == load_frame_r);
  assign array_hit = load_written_r && (ring_rdata[ENTRY_W-1:TRIG_BITS] ==
      load_frame_r[FRAME_W-1:RING_W]);
  assign ring_hit = passed_hit_r || array_hit;
  assign ontime_load = read_pending_r && (bypass_hit || queue_hit || ring_hit) &&
      (!sent_any_r || frame_after(
      load_frame_r, sent_last_r
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_any_r  <= 1'b0;
      sent_last_r <= '0;
    end else if (ontime_load) begin
      sent_any_r  <= 1'b1;
      sent_last_r <= load_frame_r;
    end
  end

  // Outputs
  assign o_load = ontime_load;
  assign o_load_frame = load_frame_r;
  assign o_bypass_hit = bypass_hit;
  assign o_queue_hit = queue_hit;
  assign o_queue_word = queue_hit_word;
  assign o_ring_word = passed_hit_r ? passed_word_r : ring_rdata[TRIG_BITS-1:0];

  // The read pipeline follows a RAM that returns data in the third cycle
  if (RAM_READ_LATENCY != 3) begin : g_latency_check
    $error("tct_trig_ring: RAM_READ_LATENCY %0d is not 3", RAM_READ_LATENCY);
  end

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

  a_passed_one_source :
  assert property (read_pending_r && passed_hit_r |-> !array_hit && !bypass_hit);

  // Reads come in phase 0 and their data in phase 1
  a_read_data_phase :
  assert property (read_pending_r |-> i_phase);
`endif

endmodule
