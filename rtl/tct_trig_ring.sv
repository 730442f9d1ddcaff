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
    input  logic   [LATENCY_W-1:0] i_new_latency,
    input  logic                   i_fin_valid,
    input  logic                   i_fin_late,
    input  frame_t                 i_fin_frame,
    input  logic   [TRIG_BITS-1:0] i_fin_word,
    output logic                   o_load,
    output frame_t                 o_load_frame,
    output logic                   o_bypass_hit,
    output logic   [TRIG_BITS-1:0] o_ring_word
);

  localparam int RING_W = (TRIG_RING_FRAMES > 1) ? $clog2(TRIG_RING_FRAMES) : 1;
  localparam int TAG_W = FRAME_W - RING_W;
  localparam int ENTRY_W = TAG_W + TRIG_BITS;
  localparam int READ_AHEAD = 2;
  localparam int POP_AHEAD = READ_AHEAD + 1;

  // A LATENCY generation waits from its request until the read due at C + LATENCY, fewer than
  // LATENCY_MAX + COMMIT_LEAD frames later, and requests are at least COMMIT_SPACING frames apart
  // because PENDING holds until the release of C + 32. This many waiting generations therefore
  // cover every commit sequence.
  localparam int COMMIT_SPACING = COMMIT_LEAD + COMMIT_HOLD + 1;
  localparam int WAITING = 1 + (LATENCY_MAX + COMMIT_LEAD - 1) / COMMIT_SPACING;

  typedef frame_t [WAITING-1:0] waiting_t;

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction

  // Ring
  logic                            ring_we;
  frame_t                          ring_wframe;
  logic     [       TRIG_BITS-1:0] ring_wword;
  logic                            ring_re;
  logic     [          RING_W-1:0] ring_raddr;
  logic     [         ENTRY_W-1:0] ring_rdata;
  logic     [TRIG_RING_FRAMES-1:0] ring_written_r;

  // Generation in force and the generations waiting for their C + LATENCY, oldest first
  frame_t                          read_offset_r;
  frame_t                          read_offset_nxt;
  frame_t                          limit_r;
  frame_t                          limit_nxt;
  logic     [         WAITING-1:0] wait_valid_r;
  logic     [         WAITING-1:0] wait_valid_nxt;
  waiting_t                        wait_first_r;
  waiting_t                        wait_first_nxt;
  waiting_t                        wait_reach_r;
  waiting_t                        wait_reach_nxt;
  waiting_t                        wait_offset_r;
  waiting_t                        wait_offset_nxt;
  waiting_t                        wait_end_r;
  waiting_t                        wait_end_nxt;
  logic     [         WAITING-1:0] wait_last;
  logic     [         WAITING-1:0] wait_shifted;
  logic     [         WAITING-1:0] keep_before;

  // Generation of the pending commit
  logic                            new_open_r;
  logic                            new_ready_r;
  logic                            new_done_r;
  frame_t                          new_reach_r;
  frame_t                          new_offset_r;
  frame_t                          new_limit_r;
  logic     [         WAITING-1:0] keep_r;
  logic     [         WAITING-1:0] place;
  logic                            insert;
  logic                            insert_reached;

  // Move to the next generation
  frame_t                          pop_ahead_r;
  frame_t                          pop_limit_r;
  logic                            pop;

  // Read scheduling
  frame_t                          read_frame;
  logic                            read_due;
  frame_t                          load_due_r;
  logic                            superseded;

  // Reads in flight
  logic                            read_issued_r;
  logic                            read_wait_r;
  logic                            read_pending_r;
  frame_t                          read_frame_r;
  logic                            read_written_r;
  frame_t                          load_frame_r;
  logic                            load_written_r;
  logic                            passed_hit_r;
  logic     [       TRIG_BITS-1:0] passed_word_r;

  // On-time load
  logic                            bypass_hit;
  logic                            array_hit;
  logic                            ring_hit;
  logic                            ontime_load;
  logic                            sent_any_r;
  frame_t                          sent_last_r;

  // Write on-time words in phase 1, because phase 0 reads. The unit finalizes every word in
  // phase 0, so a word is written in the cycle after it.
  assign ring_we = i_phase && i_fin_valid && !i_fin_late;
  assign ring_wframe = i_fin_frame;
  assign ring_wword = i_fin_word;

  // Clear the slot of a late word, because no on-time word is left in it. A slot that kept an old
  // word would match again once the 16-bit frame number comes round.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < TRIG_RING_FRAMES; slot++) begin
        ring_written_r[slot] <= 1'b0;
      end
    end else if (i_phase && i_fin_valid) begin
      ring_written_r[i_fin_frame[RING_W-1:0]] <= !i_fin_late;
    end
  end

  // Take the pending commit's generation once its request is seen. The commit frame and the
  // shadow LATENCY hold while the commit is pending.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_open_r  <= 1'b0;
      new_ready_r <= 1'b0;
      new_done_r  <= 1'b0;
    end else begin
      new_open_r  <= i_commit_pending;
      new_ready_r <= i_commit_pending && new_open_r;
      new_done_r  <= i_commit_pending && (new_done_r || insert);
    end
  end

  // Form the sums and compares a cycle before their use
  always_ff @(posedge i_clk) begin
    new_reach_r  <= i_commit_frame + FRAME_W'(i_new_latency);
    new_offset_r <= FRAME_W'(i_new_latency) - FRAME_W'(READ_AHEAD);
    new_limit_r  <= i_commit_frame + read_offset_r;
    pop_ahead_r  <= i_frame + FRAME_W'(POP_AHEAD);
    load_due_r   <= i_frame + FRAME_W'(1);
    for (int index = 0; index < WAITING; index++) begin
      keep_r[index] <= wait_valid_r[index] && frame_after(new_reach_r, wait_reach_r[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    pop_limit_r <= wait_end_r[0] + wait_offset_r[0];
  end

  // Change the queue in phase 1 only, so that the limit is ready for the read in phase 0. The
  // oldest waiting generation takes over when the next read is due at its C + LATENCY, and a new
  // generation drops every waiting one that would take over no earlier. A generation's frames end
  // at the C of the next commit, even when that commit's generation is dropped.
  assign pop = i_phase && wait_valid_r[0] && frame_reached(pop_ahead_r, wait_reach_r[0]);
  assign insert = i_phase && new_ready_r && !new_done_r && !pop;
  assign insert_reached = frame_reached(pop_ahead_r, new_reach_r);

  // Place the new generation after the ones it keeps
  always_comb begin
    wait_shifted = '0;
    keep_before  = '1;
    for (int index = 0; index < WAITING - 1; index++) begin
      wait_shifted[index]  = wait_valid_r[index+1];
      keep_before[index+1] = keep_r[index];
    end
    for (int index = 0; index < WAITING; index++) begin
      place[index] = keep_before[index] && (!keep_r[index] || (index == WAITING - 1));
      wait_last[index] = wait_valid_r[index] && !wait_shifted[index];
    end
  end

  // Shift the queue, or insert the new generation
  always_comb begin
    read_offset_nxt = read_offset_r;
    limit_nxt       = limit_r;
    wait_valid_nxt  = wait_valid_r;
    wait_first_nxt  = wait_first_r;
    wait_reach_nxt  = wait_reach_r;
    wait_offset_nxt = wait_offset_r;
    wait_end_nxt    = wait_end_r;
    if (pop) begin
      read_offset_nxt = wait_offset_r[0];
      limit_nxt       = pop_limit_r;
      wait_valid_nxt  = wait_shifted;
      for (int index = 0; index < WAITING - 1; index++) begin
        wait_first_nxt[index]  = wait_first_r[index+1];
        wait_reach_nxt[index]  = wait_reach_r[index+1];
        wait_offset_nxt[index] = wait_offset_r[index+1];
        wait_end_nxt[index]    = wait_end_r[index+1];
      end
    end else if (insert) begin
      if (!wait_valid_r[0]) begin
        limit_nxt = new_limit_r;
      end
      if (place[0] && insert_reached) begin
        read_offset_nxt = new_offset_r;
        wait_valid_nxt  = '0;
      end else begin
        wait_valid_nxt = keep_r | place;
      end
      for (int index = 0; index < WAITING; index++) begin
        if (keep_r[index] && wait_last[index]) begin
          wait_end_nxt[index] = i_commit_frame;
        end
        if (place[index]) begin
          wait_first_nxt[index]  = i_commit_frame;
          wait_reach_nxt[index]  = new_reach_r;
          wait_offset_nxt[index] = new_offset_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_offset_r <= FRAME_W'(RESET_LATENCY - READ_AHEAD);
      wait_valid_r  <= '0;
    end else begin
      read_offset_r <= read_offset_nxt;
      wait_valid_r  <= wait_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_r       <= limit_nxt;
    wait_first_r  <= wait_first_nxt;
    wait_reach_r  <= wait_reach_nxt;
    wait_offset_r <= wait_offset_nxt;
    wait_end_r    <= wait_end_nxt;
  end

  // Read the frame due two frames ahead under the generation in force, because the ring returns
  // its data in the third cycle. A frame at or after the first frame of the next generation is
  // due only under that generation.
  assign read_frame = i_frame - read_offset_r;
  assign read_due = !wait_valid_r[0] || !frame_reached(i_frame, limit_r);
  assign ring_re = i_synced && !i_phase && read_due;
  assign ring_raddr = read_frame[RING_W-1:0];

  // Drop a word that the pending commit's generation has taken over, for the reads issued before
  // that generation joined the queue
  assign superseded = new_open_r && frame_reached(
      load_due_r, new_reach_r
  ) && !frame_reached(
      load_frame_r, i_commit_frame
  );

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
      read_pending_r <= read_wait_r;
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
  assign ontime_load = read_pending_r && (bypass_hit || ring_hit) && !superseded && (!sent_any_r
      || frame_after(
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

  // The ring has one port, and no on-time word comes out of phase
  a_ring_one_access :
  assert property (!(ring_we && ring_re));

  a_write_phase :
  assert property (i_fin_valid && !i_fin_late |-> i_phase);

  // An on-time read finds its frame in one place only
  a_passed_one_source :
  assert property (read_pending_r && passed_hit_r |-> !array_hit && !bypass_hit);

  // Reads come in phase 0 and their data in phase 1
  a_read_data_phase :
  assert property (read_pending_r |-> i_phase);

  // At most one read per counter frame
  a_one_read_per_frame :
  assert property (ring_re |-> !i_phase);

  // No generation is lost. The queue holds the waiting generations oldest first, in commit order
  // and in the order in which they take over.
  a_generation_kept :
  assert property (insert |-> !keep_r[WAITING-1]);

  a_waiting_prefix :
  assert property ((wait_valid_r & (wait_valid_r + 1'b1)) == '0);

  for (genvar index = 1; index < WAITING; index++) begin : g_wait_order
    a_waiting_order :
    assert property (wait_valid_r[index] |-> frame_after(
        wait_first_r[index], wait_first_r[index-1]
    ) && frame_after(
        wait_reach_r[index], wait_reach_r[index-1]
    ));
  end

  // A pending commit's generation joins the queue within a frame per waiting generation
  a_generation_joins :
  assert property (new_ready_r && !new_done_r |-> ##[0:2*WAITING+2] (insert || !i_commit_pending));

  // Outside a pending commit the generation in force is the newest one reached
  a_newest_reached :
  assert property (!i_phase && !new_open_r && wait_valid_r[0] |-> !frame_reached(
      i_frame + FRAME_W'(READ_AHEAD), wait_reach_r[0]
  ));
`endif

endmodule
