// Link lane

module tct_link_lane
  import tct_pkg::*;
#(
    parameter  bit HODO  = 1'b0,
    localparam int SLOTS = 1 << LFRAME_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_link_valid,
    input  logic    [           31:0]            i_link_data,
    input  logic                                 i_synced,
    input  frame_t                               i_write_open,
    input  logic                                 i_rel_valid,
    input  logic    [   LFRAME_W-1:0]            i_rel_slot,
    input  logic                                 i_rel_switch,
    input  logic    [      SLOTS-1:0]            i_clear_slots,
    input  logic                                 i_cut,
    input  logic    [      SLOTS-1:0]            i_cut_slots,
    input  logic                                 i_flush,
    input  logic    [    NSAMP_W-1:0]            i_nsamples,
    input  logic                                 i_commit_pending,
    input  frame_t                               i_commit_frame,
    input  logic                                 i_tbl_we,
    input  logic    [       CH_W-1:0]            i_tbl_index,
    input  logic    [ APB_DATA_W-1:0]            i_tbl_wdata,
    input  logic    [       CH_W-1:0]            i_tbl_rindex,
    output logic    [ APB_DATA_W-1:0]            o_tbl_rdata,
    input  logic                                 i_mon_snapshot,
    input  logic                                 i_mon_clear,
    input  logic    [            2:0]            i_mon_select,
    output logic    [  COUNTER_W-1:0]            o_mon_rdata,
    output logic                                 o_locked,
    output energy_t [CH_PER_LINK-1:0]            o_rel_energy,
    output logic                                 o_rel_err,
    output logic    [    NUM_AUX-1:0][RAW_W-1:0] o_rel_aux_nxt
);

  // The calibration result appears this many cycles after its inputs
  localparam int CALIB_STAGES = 7;
  localparam int TAG_W = LFRAME_W - 1;
  localparam int VALUE_W = HODO ? RAW_W : E_W;
  localparam int WIDTH = 1 + CH_W + VALUE_W;
  localparam int READS = HODO ? CH_PER_LINK : CH_PER_LINK / 2;
  localparam int TAG_SLOTS = 2 * READS;
  localparam int PTR_W = $clog2(LINK_BUF_DEPTH) + 1;

  typedef struct packed {
    logic               aux;
    logic [CH_W-1:0]    channel;
    logic [TAG_W-1:0]   tag;
    logic [VALUE_W-1:0] value;
  } meta_t;

  typedef struct packed {
    logic               aux;
    logic [CH_W-1:0]    channel;
    logic [VALUE_W-1:0] value;
  } entry_t;

  // Checker
  logic       [             CH_W-1:0]            check_channel;
  logic                                          commit_record;
  logic                                          store;
  logic                                          store_aux;
  logic       [         LFRAME_W-1:0]            check_slot;
  logic       [             CH_W-1:0]            store_channel;
  logic       [            RAW_W-1:0]            store_value;
  logic                                          in_time;
  logic                                          closes;
  logic                                          mark;
  logic       [NUM_LINK_COUNTERS-1:0]            sequence_events;
  logic       [NUM_LINK_COUNTERS-1:0]            check_events;

  // Calibration
  logic                                          switch_tables;
  cal_entry_t                                    lookup;
  logic       [          NSAMP_W-1:0]            lookup_nsamples;
  logic       [       CALIB_STAGES:0]            meta_valid_r;
  meta_t      [       CALIB_STAGES:0]            meta_r;
  logic       [            RAW_W-1:0]            raw_r;
  logic       [            PED_W-1:0]            pedestal_r;
  logic       [           GAIN_W-1:0]            gain_r;
  logic       [          NSAMP_W-1:0]            nsamples_r;
  energy_t                                       energy;
  meta_t                                         write;
  entry_t                                        write_entry;
  logic                                          write_valid;

  // Buffer and reader
  logic                                          second;
  logic       [            READS-1:0][WIDTH-1:0] data;
  logic       [        TAG_SLOTS-1:0]            tag_valid;
  logic       [        TAG_SLOTS-1:0][TAG_W-1:0] tag;
  logic       [            PTR_W-1:0]            advance;
  logic       [            PTR_W-1:0]            flushed;
  // Occupancy and head are only checked in assertions
  // verilator lint_off UNUSEDSIGNAL
  logic       [            PTR_W-1:0]            count;
  logic       [            TAG_W-1:0]            head_tag;
  // verilator lint_on UNUSEDSIGNAL

  // Release
  logic                                          missing;
  logic                                          incomplete;
  logic       [                  1:0]            err_r;

  // Check arrivals
  tct_link_checker #(
      .HODO(HODO)
  ) u_checker (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_valid     (i_link_valid),
      .i_link_data      (i_link_data),
      .i_synced         (i_synced),
      .i_write_open     (i_write_open),
      .i_commit_pending (i_commit_pending),
      .i_commit_frame   (i_commit_frame),
      .i_enable         (lookup.enable),
      .i_freed          (advance),
      .i_flushed        (flushed),
      .o_channel        (check_channel),
      .o_commit_record  (commit_record),
      .o_store          (store),
      .o_store_aux      (store_aux),
      .o_slot           (check_slot),
      .o_store_channel  (store_channel),
      .o_store_value    (store_value),
      .o_in_time        (in_time),
      .o_closes         (closes),
      .o_mark           (mark),
      .o_locked         (o_locked),
      .o_sequence_events(sequence_events),
      .o_check_events   (check_events)
  );

  // Keep the frame states
  tct_link_status u_status (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (check_slot),
      .i_in_time    (in_time),
      .i_closes     (closes),
      .i_mark       (mark),
      .i_clear_slots(i_clear_slots),
      .i_cut        (i_cut),
      .i_cut_slots  (i_cut_slots),
      .i_rel_valid  (i_rel_valid),
      .i_rel_slot   (i_rel_slot),
      .o_missing    (missing),
      .o_incomplete (incomplete)
  );

  // Switch tables at the first record of frame C or later, or at the release of frame C
  assign switch_tables = (commit_record && i_commit_pending) || i_rel_switch;

  tct_link_table u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_switch    (switch_tables),
      .i_nsamples  (i_nsamples),
      .i_channel   (check_channel),
      .o_entry     (lookup),
      .o_nsamples  (lookup_nsamples),
      .i_tbl_we    (i_tbl_we),
      .i_tbl_index (i_tbl_index),
      .i_tbl_wdata (i_tbl_wdata),
      .i_tbl_rindex(i_tbl_rindex),
      .o_tbl_rdata (o_tbl_rdata)
  );

  // Carry the stored records through calibration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[CALIB_STAGES-1:0], store};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= '{
        aux: store_aux,
        channel: store_channel,
        tag: check_slot[TAG_W-1:0],
        value: VALUE_W'(store_value)
    };
    for (int stage = 1; stage <= CALIB_STAGES; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
    raw_r <= store_value;
    pedestal_r <= lookup.pedestal;
    gain_r <= lookup.gain;
    nsamples_r <= lookup_nsamples;
  end

  tct_calib u_calib (
      .i_clk     (i_clk),
      .i_raw     (raw_r),
      .i_pedestal(pedestal_r),
      .i_gain    (gain_r),
      .i_nsamples(nsamples_r),
      .o_energy  (energy)
  );

  // Write the calibrated entry, or the raw amplitude of an aux record
  assign write = meta_r[CALIB_STAGES];
  assign write_valid = meta_valid_r[CALIB_STAGES];
  assign write_entry = '{
          aux: write.aux,
          channel: write.channel,
          value: write.aux ? write.value : VALUE_W'(energy)
      };

  tct_link_buffer #(
      .WIDTH(WIDTH),
      .TAG_W(TAG_W),
      .READS(READS),
      .KEY_W(1 + CH_W)
  ) u_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (write_valid),
      .i_write_tag (write.tag),
      .i_write_data(write_entry),
      .i_second    (second),
      .o_data      (data),
      .o_tag_valid (tag_valid),
      .o_tag       (tag),
      .i_advance   (advance),
      .i_flush     (i_flush),
      .o_flushed   (flushed),
      .o_count     (count),
      .o_head_tag  (head_tag)
  );

  // Read the released frame
  tct_link_reader #(
      .HODO   (HODO),
      .VALUE_W(VALUE_W),
      .TAG_W  (TAG_W),
      .READS  (READS)
  ) u_reader (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rel_valid(i_rel_valid),
      .i_rel_tag  (i_rel_slot[TAG_W-1:0]),
      .o_second   (second),
      .i_data     (data),
      .i_tag_valid(tag_valid),
      .i_tag      (tag),
      .o_advance  (advance),
      .o_energy   (o_rel_energy),
      .o_aux_nxt  (o_rel_aux_nxt)
  );

  // Carry the frame flag to the energy map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= {err_r[0], missing || incomplete};
    end
  end

  assign o_rel_err = err_r[1];

  // Count errors
  tct_link_counters u_counters (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sequence_events(sequence_events),
      .i_check_events   (check_events),
      .i_missing        (missing),
      .i_incomplete     (incomplete),
      .i_flushed        (flushed),
      .i_snapshot       (i_mon_snapshot),
      .i_clear          (i_mon_clear),
      .i_select         (i_mon_select),
      .o_rdata          (o_mon_rdata)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // At every release the head entry belongs to the released frame or a later one, and no entry
  // lies beyond the early limit, because every entry was checked against a pointer at or
  // before the released frame
  a_head_not_behind :
  assert property (i_rel_valid && (count != '0) |-> int'(TAG_W'(head_tag - i_rel_slot[TAG_W-1:0]))
      <= LINK_EARLY_LIMIT);

  // The time base plans releases for a write LINK_WRITE_CYCLES after arrival: the port
  // register, two checker stages and the calibration pipeline
  if (LINK_WRITE_CYCLES != CALIB_STAGES + 3) begin : g_write_cycles
    $error("link write latency %0d differs from LINK_WRITE_CYCLES", CALIB_STAGES + 3);
  end

  // A frame of 16 hits, or of 16 tiles and 3 aux entries, fits the two reads
  a_reads_cover :
  assert property (2 * READS >= CH_PER_LINK + (HODO ? NUM_AUX : 0));

  a_write_known :
  assert property (!$isunknown({write_valid, store, switch_tables}));
`endif

endmodule
