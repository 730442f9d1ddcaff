// Link reception and alignment

module tct_link_rx
  import tct_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic    [RESET_LINK_GROUPS-1:0]            i_group_rst_n,
    input  logic    [        NUM_LINKS-1:0]            i_link_valid,
    input  logic    [        NUM_LINKS-1:0][     31:0] i_link_data,
    // Phase and counter are not needed, because the release pulses carry the timing
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                       i_phase,
    input  frame_t                                     i_frame,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       i_synced,
    input  logic                                       i_rel_valid,
    input  frame_t                                     i_rel_frame,
    input  frame_t                                     i_rel_next,
    input  frame_t                                     i_plan_open,
    input  logic                                       i_realign,
    // Only the sample count is used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                       i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                       i_commit_pending,
    input  frame_t                                     i_commit_frame,
    input  logic                                       i_tbl_we,
    input  logic    [      TBL_INDEX_W-1:0]            i_tbl_addr,
    input  logic    [       APB_DATA_W-1:0]            i_tbl_wdata,
    input  logic    [      TBL_INDEX_W-1:0]            i_tbl_raddr,
    output logic    [       APB_DATA_W-1:0]            o_tbl_rdata,
    input  logic                                       i_mon_snapshot,
    input  logic                                       i_mon_clear,
    input  logic    [       APB_ADDR_W-1:0]            i_mon_addr,
    output logic                                       o_rel_valid,
    output frame_t                                     o_rel_frame,
    output energy_t [        NUM_XTALS-1:0]            o_rel_energy,
    output energy_t [        NUM_TILES-1:0]            o_rel_tile,
    output logic    [          NUM_AUX-1:0][RAW_W-1:0] o_rel_aux,
    output logic    [        NUM_LINKS-1:0]            o_rel_link_err,
    output logic                                       o_rel_err,
    output logic    [        NUM_LINKS-1:0]            o_link_locked,
    output logic    [       APB_DATA_W-1:0]            o_mon_rdata
);

  localparam int LANE_W = TBL_INDEX_W - CH_W;
  localparam int SLOTS = 1 << LFRAME_W;

  // Cycles from the release to the energy map
  localparam int MAP_DELAY = 3;

  // A realignment at the release of frame C arrives from the time base in cycle T_C - 9. The
  // frame states are marked after the checks of arrivals up to T_C - 9, and the buffers are
  // flushed once frame C has been read, at the end of T_C + 1.
  localparam int CUT_DELAY = 3;
  localparam int FLUSH_DELAY = 10;

  // Frames after C that can hold a state at the cut, counted from C
  localparam int CUT_SPAN = SLOTS / 2 - 1;

  localparam logic [APB_ADDR_W-1:0] MON_ALIGN_ERROR = MON_TIMEBASE_BASE + APB_ADDR_W'(8);
  localparam int MON_LINK_W = 7;
  localparam int MON_COUNTER_LSB = 2;
  localparam int MON_LINK_LSB = 5;

  logic    [  NUM_LINKS-1:0]                             link_valid_r;
  logic    [  NUM_LINKS-1:0][           31:0]            link_data_r;
  frame_t                                                write_open_r;
  logic                                                  arrival_synced_r;

  frame_t                                                previous_next_r;
  frame_t                                                clear_span;
  logic    [      SLOTS-1:0]                             clear_run;
  logic    [      SLOTS-1:0]                             clear_mask;
  logic    [      SLOTS-1:0]                             clear_slots_r;
  frame_t                                                rel_commit_gap;
  logic                                                  rel_switch;
  logic    [FLUSH_DELAY-1:0]                             realign_r;
  logic    [      SLOTS-1:0]                             cut_slots_r;

  logic    [  NUM_LINKS-1:0][ APB_DATA_W-1:0]            lane_tbl_rdata;
  logic    [  NUM_LINKS-1:0][  COUNTER_W-1:0]            lane_mon_rdata;
  energy_t [  NUM_LINKS-1:0][CH_PER_LINK-1:0]            lane_energy;
  logic    [  NUM_LINKS-1:0]                             lane_err;
  logic    [  NUM_LINKS-1:0][    NUM_AUX-1:0][RAW_W-1:0] lane_aux;

  logic    [     LANE_W-1:0]                             tbl_lane;
  logic    [     LANE_W-1:0]                             tbl_read_lane;
  logic    [ APB_DATA_W-1:0]                             tbl_rdata_r;

  logic    [    NUM_AUX-1:0][      RAW_W-1:0]            aux_max;
  logic    [    NUM_AUX-1:0][      RAW_W-1:0]            rel_aux_r;
  logic    [  MAP_DELAY-1:0]                             rel_valid_r;
  frame_t  [  MAP_DELAY-1:0]                             rel_frame_r;

  logic    [  COUNTER_W-1:0]                             align_count_r;
  logic    [  COUNTER_W-1:0]                             align_snap_r;
  logic    [ MON_LINK_W-1:0]                             mon_link;
  logic    [            2:0]                             mon_select;
  logic                                                  mon_link_hit;
  logic    [ APB_DATA_W-1:0]                             mon_rdata_r;
  logic    [ APB_DATA_W-1:0]                             mon_rdata_nxt;

  // Register the records at the port, with the release pointer that their write will meet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r     <= '0;
      write_open_r     <= '0;
      arrival_synced_r <= 1'b0;
    end else begin
      link_valid_r     <= i_link_valid;
      write_open_r     <= i_plan_open;
      arrival_synced_r <= i_synced;
    end
  end

  always_ff @(posedge i_clk) begin
    link_data_r <= i_link_data;
  end

  // Clear the state of the released frame and of any frame passed by a lowered delay
  assign clear_span = i_rel_frame - previous_next_r;

  always_comb begin
    for (int offset = 0; offset < SLOTS; offset++) begin
      clear_run[offset] = clear_span >= FRAME_W'(offset);
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      clear_mask[slot] = clear_run[LFRAME_W'(slot)-previous_next_r[LFRAME_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_next_r <= '0;
      clear_slots_r   <= '0;
    end else begin
      previous_next_r <= i_rel_next;
      clear_slots_r   <= i_rel_valid ? clear_mask : '0;
    end
  end

  // Switch every calibration table at the release of frame C or a later one
  assign rel_commit_gap = i_rel_frame - i_commit_frame;
  assign rel_switch = i_rel_valid && i_commit_pending && !rel_commit_gap[FRAME_W-1];

  // Time the realignment and pick the frames after C
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      realign_r   <= '0;
      cut_slots_r <= '0;
    end else begin
      realign_r <= {realign_r[FLUSH_DELAY-2:0], i_realign};
      if (i_realign) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          cut_slots_r[slot] <= (LFRAME_W'(slot) - i_commit_frame[LFRAME_W-1:0] - LFRAME_W'(1))
              < LFRAME_W'(CUT_SPAN);
        end
      end
    end
  end

  // Decode the table bus. Indices past the last link are other tables.
  assign tbl_lane = i_tbl_addr[TBL_INDEX_W-1:CH_W];
  assign tbl_read_lane = i_tbl_raddr[TBL_INDEX_W-1:CH_W];

  // Build one lane per link, with the reset of its group
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_lane
    tct_link_lane #(
        .HODO(link >= NUM_XLINKS)
    ) u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_group_rst_n[link/RESET_GROUP_LINKS]),
        .i_link_valid    (link_valid_r[link]),
        .i_link_data     (link_data_r[link]),
        .i_synced        (arrival_synced_r),
        .i_write_open    (write_open_r),
        .i_rel_valid     (i_rel_valid),
        .i_rel_slot      (i_rel_frame[LFRAME_W-1:0]),
        .i_rel_switch    (rel_switch),
        .i_clear_slots   (clear_slots_r),
        .i_cut           (realign_r[CUT_DELAY-1]),
        .i_cut_slots     (cut_slots_r),
        .i_flush         (realign_r[FLUSH_DELAY-1]),
        .i_nsamples      (i_cfg.cluster.nsamples),
        .i_commit_pending(i_commit_pending),
        .i_commit_frame  (i_commit_frame),
        .i_tbl_we        (i_tbl_we && (tbl_lane == LANE_W'(link))),
        .i_tbl_index     (i_tbl_addr[CH_W-1:0]),
        .i_tbl_wdata     (i_tbl_wdata),
        .i_tbl_rindex    (i_tbl_raddr[CH_W-1:0]),
        .o_tbl_rdata     (lane_tbl_rdata[link]),
        .i_mon_snapshot  (i_mon_snapshot),
        .i_mon_clear     (i_mon_clear),
        .i_mon_select    (mon_select),
        .o_mon_rdata     (lane_mon_rdata[link]),
        .o_locked        (o_link_locked[link]),
        .o_rel_energy    (lane_energy[link]),
        .o_rel_err       (lane_err[link]),
        .o_rel_aux_nxt   (lane_aux[link])
    );
  end

  // Map crystal energies in index order
  for (genvar link = 0; link < NUM_XLINKS; link++) begin : g_xtal
    assign o_rel_energy[link*CH_PER_LINK+:CH_PER_LINK] = lane_energy[link];
  end

  // Map tiles, without the unused channels of the last hodoscope link
  for (genvar tile = 0; tile < NUM_TILES; tile++) begin : g_tile
    assign o_rel_tile[tile] = lane_energy[NUM_XLINKS+tile/CH_PER_LINK][tile%CH_PER_LINK];
  end

  // Take the largest aux value over the hodoscope links. Every pair is compared at once, so the
  // selection takes one comparator and one mux level whatever the number of links.
  always_comb begin
    aux_max = '0;
    for (int line = 0; line < NUM_AUX; line++) begin
      for (int link = NUM_XLINKS; link < NUM_LINKS; link++) begin
        logic wins;
        wins = 1'b1;
        for (int other = NUM_XLINKS; other < NUM_LINKS; other++) begin
          if (other < link) begin
            wins = wins && (lane_aux[link][line] > lane_aux[other][line]);
          end else if (other > link) begin
            wins = wins && (lane_aux[link][line] >= lane_aux[other][line]);
          end
        end
        if (wins) begin
          aux_max[line] = aux_max[line] | lane_aux[link][line];
        end
      end
    end
  end

  // Delay the release to the energy map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= '0;
      rel_frame_r <= '0;
      rel_aux_r   <= '0;
    end else begin
      rel_valid_r <= {rel_valid_r[MAP_DELAY-2:0], i_rel_valid};
      rel_frame_r <= {rel_frame_r[MAP_DELAY-2:0], i_rel_frame};
      if (rel_valid_r[MAP_DELAY-2]) begin
        rel_aux_r <= aux_max;
      end
    end
  end

  // Read the shadow table, 0 outside the calibration entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_rdata_r <= '0;
    end else begin
      tbl_rdata_r <= '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (tbl_read_lane == LANE_W'(link)) begin
          tbl_rdata_r <= lane_tbl_rdata[link];
        end
      end
    end
  end

  // Count frames released with an alignment error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_count_r <= '0;
      align_snap_r  <= '0;
    end else begin
      align_count_r <= (i_mon_clear ? '0 : align_count_r) + COUNTER_W'(o_rel_valid && o_rel_err);
      if (i_mon_snapshot) begin
        align_snap_r <= align_count_r;
      end
    end
  end

  // Read the monitor snapshot
  assign mon_link = i_mon_addr[MON_LINK_LSB+:MON_LINK_W];
  assign mon_select = i_mon_addr[MON_COUNTER_LSB+:3];
  assign mon_link_hit = (i_mon_addr[APB_ADDR_W-1:MON_LINK_LSB+MON_LINK_W]
      == MON_LINK_BASE[APB_ADDR_W-1:MON_LINK_LSB+MON_LINK_W])
      && (i_mon_addr[MON_COUNTER_LSB-1:0] == '0);

  always_comb begin
    mon_rdata_nxt = '0;
    if (i_mon_addr == MON_ALIGN_ERROR) begin
      mon_rdata_nxt = align_snap_r;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (mon_link_hit && (mon_link == MON_LINK_W'(link))) begin
        mon_rdata_nxt = lane_mon_rdata[link];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_rdata_r <= '0;
    end else begin
      mon_rdata_r <= mon_rdata_nxt;
    end
  end

  // Drive the outputs
  assign o_rel_valid = rel_valid_r[MAP_DELAY-1];
  assign o_rel_frame = rel_frame_r[MAP_DELAY-1];
  assign o_rel_aux = rel_aux_r;
  assign o_rel_link_err = lane_err;
  assign o_rel_err = |lane_err;
  assign o_tbl_rdata = tbl_rdata_r;
  assign o_mon_rdata = mon_rdata_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The released frame is among the cleared ones
  a_clear_release :
  assert property (i_rel_valid |=> clear_slots_r[$past(i_rel_frame[LFRAME_W-1:0])]);

  // R only moves at a release or at the sync
  a_next_moves :
  assert property (i_rel_next != previous_next_r && $past(
      i_synced
  ) |-> $past(
      i_rel_valid
  ) || i_rel_valid);

  // The write pointer of the plan never falls behind the release pointer
  a_plan_ahead :
  assert property (i_synced && $past(i_synced) |-> $signed(i_plan_open - i_rel_next) >= 0);

  // The map leaves in the second cycle of a frame, three cycles after the release
  a_map_delay :
  assert property (i_rel_valid |-> ##MAP_DELAY o_rel_valid && (o_rel_frame == $past(
      i_rel_frame, MAP_DELAY
  )));

  // A realignment comes with a commit, whose frame stays put until the flush
  a_realign_commit :
  assert property (i_realign |-> i_commit_pending ##1 $stable(i_commit_frame) [* FLUSH_DELAY]);

  a_release_known :
  assert property (!$isunknown({i_rel_valid, i_synced, i_tbl_we, i_realign}));

  // Every lane is in reset with the unit
  a_group_reset :
  assert property (disable iff (1'b0) i_group_rst_n == {RESET_LINK_GROUPS{i_rst_n}});
`endif

endmodule
