// Link buffer reader and staging

module tct_link_reader
  import tct_pkg::*;
#(
    parameter bit HODO = 1'b0,
    parameter int SLOT_COUNT = 16,
    localparam int SLOT_W = $clog2(SLOT_COUNT)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_head_valid,
    input  frame_t                                     i_head_frame,
    input  logic    [           KIND_W-1:0]            i_head_kind,
    input  logic                                       i_head_bad,
    input  logic                                       i_head_last,
    input  logic    [             CH_W-1:0]            i_head_channel,
    input  logic    [            RAW_W-1:0]            i_head_value,
    output logic                                       o_pop,
    input  frame_t                                     i_open_frame,
    input  logic                                       i_rel_valid,
    input  frame_t                                     i_rel_frame,
    input  logic    [       SLOT_COUNT-1:0]            i_clear_slots,
    input  logic                                       i_overflow_mark,
    input  logic    [          NSAMP_W-1:0]            i_nsamples,
    input  logic                                       i_commit_pending,
    input  frame_t                                     i_commit_frame,
    input  logic                                       i_tbl_we,
    input  logic    [             CH_W-1:0]            i_tbl_index,
    input  logic    [       APB_DATA_W-1:0]            i_tbl_wdata,
    input  logic    [             CH_W-1:0]            i_tbl_rindex,
    output logic    [       APB_DATA_W-1:0]            o_tbl_rdata,
    output energy_t [      CH_PER_LINK-1:0]            o_rel_energy,
    output logic                                       o_rel_err,
    output logic                                       o_release_err,
    output logic    [          NUM_AUX-1:0][RAW_W-1:0] o_release_aux,
    output logic    [NUM_LINK_COUNTERS-1:0]            o_events
);

  // The calibration result appears this many cycles after its inputs
  localparam int CALIB_STAGES = 7;
  localparam int DATA_W = GAIN_W + PED_W;
  localparam int AUX_LINE_W = $clog2(NUM_AUX);
  localparam logic [NSAMP_W-1:0] NSAMPLES_RESET = NSAMP_W'(1);

  typedef struct packed {
    frame_t            frame;
    logic [KIND_W-1:0] kind;
    logic              bad;
    logic              last;
    logic              enable;
    logic [CH_W-1:0]   channel;
    logic [RAW_W-1:0]  value;
  } meta_t;

  // Tables
  logic       [      CH_PER_LINK-1:0]                  shadow_enable_r;
  logic       [      CH_PER_LINK-1:0][     DATA_W-1:0] shadow_data_r;
  logic       [      CH_PER_LINK-1:0]                  active_enable_r;
  logic       [      CH_PER_LINK-1:0][     DATA_W-1:0] active_data_r;
  logic       [          NSAMP_W-1:0]                  active_nsamples_r;
  cal_entry_t                                          lookup;
  logic       [          NSAMP_W-1:0]                  lookup_nsamples;
  logic                                                switch_tables;
  frame_t                                              head_commit_gap;
  frame_t                                              rel_commit_gap;

  // Pipeline
  frame_t                                              head_ahead;
  logic                                                pop;
  logic       [       CALIB_STAGES:0]                  valid_r;
  meta_t      [       CALIB_STAGES:0]                  meta_r;
  logic       [            PED_W-1:0]                  pedestal_r;
  logic       [           GAIN_W-1:0]                  gain_r;
  logic       [          NSAMP_W-1:0]                  nsamples_r;
  energy_t                                             energy;

  // Check the record at the write
  // The value, the aux line and the aux store are used on hodoscope links only
  // verilator lint_off UNUSEDSIGNAL
  meta_t                                               write;
  logic                                                write_valid;
  frame_t                                              write_ahead;
  logic                                                write_late;
  logic       [           SLOT_W-1:0]                  write_slot;
  logic       [       AUX_LINE_W-1:0]                  write_line;
  logic                                                touch;
  logic                                                store_hit;
  logic                                                store_aux;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                aux_duplicate;
  logic       [NUM_LINK_COUNTERS-1:0]                  write_events;

  // Staging
  logic       [       SLOT_COUNT-1:0]                  seen_r;
  logic       [       SLOT_COUNT-1:0]                  closed_r;
  logic       [       SLOT_COUNT-1:0][CH_PER_LINK-1:0] hit_r;
  energy_t    [       SLOT_COUNT-1:0][CH_PER_LINK-1:0] energy_r;

  // Release
  logic       [           SLOT_W-1:0]                  rel_slot;
  logic                                                missing;
  logic                                                incomplete;
  energy_t    [      CH_PER_LINK-1:0]                  rel_energy_r;
  logic                                                rel_err_r;
  logic                                                missing_r;
  logic                                                incomplete_r;

  // Read records of the window, and late ones to drop them
  assign head_ahead = i_head_frame - i_open_frame;
  assign pop = i_head_valid && ($signed(head_ahead) < $signed(FRAME_W'(STAGE_FRAMES)));

  // Switch tables at the first record of frame C or later, or at the release of frame C
  assign head_commit_gap = i_head_frame - i_commit_frame;
  assign rel_commit_gap = i_rel_frame - i_commit_frame;
  assign switch_tables = i_commit_pending && ((pop && !head_commit_gap[FRAME_W-1])
      || (i_rel_valid && !rel_commit_gap[FRAME_W-1]));

  // Look up the channel, in the shadow copy when the tables switch in this cycle
  always_comb begin
    if (switch_tables) begin
      lookup = {shadow_enable_r[i_head_channel], shadow_data_r[i_head_channel]};
      lookup_nsamples = i_nsamples;
    end else begin
      lookup = {active_enable_r[i_head_channel], active_data_r[i_head_channel]};
      lookup_nsamples = active_nsamples_r;
    end
  end

  // Table enables and the sample count are reset, table data is not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_enable_r   <= '0;
      active_enable_r   <= '0;
      active_nsamples_r <= NSAMPLES_RESET;
    end else begin
      if (i_tbl_we) begin
        shadow_enable_r[i_tbl_index] <= i_tbl_wdata[APB_DATA_W-1];
      end
      if (switch_tables) begin
        active_enable_r   <= shadow_enable_r;
        active_nsamples_r <= i_nsamples;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_we) begin
      shadow_data_r[i_tbl_index] <= i_tbl_wdata[DATA_W-1:0];
    end
    if (switch_tables) begin
      active_data_r <= shadow_data_r;
    end
  end

  assign o_tbl_rdata = {shadow_enable_r[i_tbl_rindex], shadow_data_r[i_tbl_rindex]};

  // Advance the pipeline valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CALIB_STAGES-1:0], pop};
    end
  end

  // Advance the pipeline data
  always_ff @(posedge i_clk) begin
    meta_r[0] <= '{
        frame: i_head_frame,
        kind: i_head_kind,
        bad: i_head_bad,
        last: i_head_last,
        enable: lookup.enable,
        channel: i_head_channel,
        value: i_head_value
    };
    for (int stage = 1; stage <= CALIB_STAGES; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
    pedestal_r <= lookup.pedestal;
    gain_r <= lookup.gain;
    nsamples_r <= lookup_nsamples;
  end

  tct_calib u_calib (
      .i_clk     (i_clk),
      .i_raw     (meta_r[0].value),
      .i_pedestal(pedestal_r),
      .i_gain    (gain_r),
      .i_nsamples(nsamples_r),
      .o_energy  (energy)
  );

  // Check the frame again at the write, because R may have moved since the read
  assign write = meta_r[CALIB_STAGES];
  assign write_valid = valid_r[CALIB_STAGES];
  assign write_ahead = write.frame - i_open_frame;
  assign write_late = write_ahead[FRAME_W-1];
  assign write_slot = write.frame[SLOT_W-1:0];
  assign write_line = write.channel[AUX_LINE_W-1:0];

  // Classify the record at the write
  always_comb begin
    write_events = '0;
    touch = 1'b0;
    store_hit = 1'b0;
    store_aux = 1'b0;
    if (write_valid) begin
      if (write_late) begin
        write_events[LCNT_LATE] = 1'b1;
      end else begin
        touch = 1'b1;
        if (write.bad || ((write.kind == KIND_HIT) && !write.enable)) begin
          write_events[LCNT_PROTOCOL] = 1'b1;
        end else if (write.kind == KIND_HIT) begin
          store_hit = !hit_r[write_slot][write.channel];
          write_events[LCNT_DUPLICATE] = !store_hit;
        end else if (write.kind == KIND_AUX) begin
          store_aux = !aux_duplicate;
          write_events[LCNT_DUPLICATE] = aux_duplicate;
        end
      end
    end
  end

  // Update the frame state of the slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r   <= '0;
      closed_r <= '0;
      hit_r    <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if (i_clear_slots[slot]) begin
          seen_r[slot]   <= 1'b0;
          closed_r[slot] <= 1'b0;
          hit_r[slot]    <= '0;
        end
      end
      if (touch) begin
        seen_r[write_slot] <= 1'b1;
        if (write.last) begin
          closed_r[write_slot] <= 1'b1;
        end
      end
      if (store_hit) begin
        hit_r[write_slot][write.channel] <= 1'b1;
      end
    end
  end

  // Energies are qualified by the hit bits, so they need no reset
  always_ff @(posedge i_clk) begin
    if (store_hit) begin
      energy_r[write_slot][write.channel] <= energy;
    end
  end

  // Stage aux lines on hodoscope links
  if (HODO) begin : g_aux
    logic [SLOT_COUNT-1:0][NUM_AUX-1:0]            aux_hit_r;
    logic [SLOT_COUNT-1:0][NUM_AUX-1:0][RAW_W-1:0] aux_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aux_hit_r <= '0;
      end else begin
        for (int slot = 0; slot < SLOT_COUNT; slot++) begin
          if (i_clear_slots[slot]) begin
            aux_hit_r[slot] <= '0;
          end
        end
        for (int line = 0; line < NUM_AUX; line++) begin
          if (store_aux && (write_line == AUX_LINE_W'(line))) begin
            aux_hit_r[write_slot][line] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int line = 0; line < NUM_AUX; line++) begin
        if (store_aux && (write_line == AUX_LINE_W'(line))) begin
          aux_r[write_slot][line] <= write.value;
        end
      end
    end

    // Decode the line, because a line field of 3 is past the last aux line
    always_comb begin
      aux_duplicate = 1'b0;
      for (int line = 0; line < NUM_AUX; line++) begin
        if (write_line == AUX_LINE_W'(line)) begin
          aux_duplicate = aux_hit_r[write_slot][line];
        end
      end
    end

    always_comb begin
      for (int line = 0; line < NUM_AUX; line++) begin
        o_release_aux[line] = aux_hit_r[rel_slot][line] ? aux_r[rel_slot][line] : '0;
      end
    end
  end else begin : g_no_aux
    assign aux_duplicate = 1'b0;
    assign o_release_aux = '0;
  end

  // Release the oldest frame
  assign rel_slot = i_rel_frame[SLOT_W-1:0];
  assign missing = !seen_r[rel_slot];
  assign incomplete = seen_r[rel_slot] && !closed_r[rel_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_energy_r <= '0;
      rel_err_r <= 1'b0;
      missing_r <= 1'b0;
      incomplete_r <= 1'b0;
    end else begin
      missing_r <= i_rel_valid && missing;
      incomplete_r <= i_rel_valid && incomplete;
      if (i_rel_valid) begin
        rel_err_r <= o_release_err;
        for (int channel = 0; channel < CH_PER_LINK; channel++) begin
          rel_energy_r[channel] <= hit_r[rel_slot][channel] ? energy_r[rel_slot][channel] : '0;
        end
      end
    end
  end

  // Drive the outputs
  assign o_pop = pop;
  assign o_rel_energy = rel_energy_r;
  assign o_rel_err = rel_err_r;
  assign o_release_err = missing || incomplete || i_overflow_mark;

  always_comb begin
    o_events = write_events;
    o_events[LCNT_MISSING] = missing_r;
    o_events[LCNT_INCOMPLETE] = incomplete_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Staging writes never meet the release or the clear of their slot
  a_write_not_released :
  assert property (touch && i_rel_valid |-> write_slot != rel_slot);

  a_write_not_cleared :
  assert property (touch |-> !i_clear_slots[write_slot]);

  // Records reach the write stage inside the window
  a_write_window :
  assert property (write_valid && !write_late |-> write_ahead < FRAME_W'(STAGE_FRAMES));

  a_pop_head :
  assert property (pop |-> i_head_valid);

  a_valid_known :
  assert property (!$isunknown({valid_r, i_rel_valid, i_head_valid}));

  a_table_write_known :
  assert property (i_tbl_we |-> !$isunknown({i_tbl_index, i_tbl_wdata}));

  // Shadow and active tables agree once a commit has switched them
  a_switch_copies :
  assert property (switch_tables |=> active_enable_r == shadow_enable_r);
`endif

endmodule
