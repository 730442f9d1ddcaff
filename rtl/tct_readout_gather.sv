// Readout record gather

module tct_readout_gather
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Cluster records, one half-frame a cycle
    input logic                       i_cluster_valid,
    input frame_t                     i_cluster_frame,
    input logic                       i_cluster_top,
    input logic    [MAX_CLUSTERS-1:0] i_cluster_rec_valid,
    input record_t [MAX_CLUSTERS-1:0] i_cluster_rec,

    // Singles records, one half-frame a cycle
    input logic                      i_single_valid,
    input frame_t                    i_single_frame,
    input logic                      i_single_top,
    input logic    [NUM_SINGLES-1:0] i_single_fire,
    input record_t [NUM_SINGLES-1:0] i_single_rec,

    // Frame request and its records three cycles later
    input  logic                      i_read_valid,
    input  frame_t                    i_read_frame,
    output logic                      o_frame_valid,
    output frame_t                    o_frame,
    output logic                      o_frame_present,
    output logic    [FRAME_WORDS-1:0] o_word_valid,
    output record_t [FRAME_WORDS-1:0] o_word
);

  localparam int CLUSTER_ENTRY_W = FRAME_W + MAX_CLUSTERS + MAX_CLUSTERS * RECORD_W;
  localparam int SINGLE_ENTRY_W = FRAME_W + NUM_SINGLES + NUM_SINGLES * RECORD_W;
  localparam int GATHER_DEPTH = 2 * GATHER_SLOTS;

  typedef struct packed {
    frame_t                     frame;
    logic [MAX_CLUSTERS-1:0]    valid;
    record_t [MAX_CLUSTERS-1:0] rec;
  } cluster_entry_t;

  typedef struct packed {
    frame_t                    frame;
    logic [NUM_SINGLES-1:0]    fire;
    record_t [NUM_SINGLES-1:0] rec;
  } single_entry_t;

  cluster_entry_t                     cluster_wdata;
  cluster_entry_t                     cluster_rdata;
  single_entry_t                      single_wdata;
  single_entry_t                      single_rdata;
  logic           [GATHER_ADDR_W-1:0] cluster_waddr;
  logic           [GATHER_ADDR_W-1:0] single_waddr;
  logic           [GATHER_ADDR_W-1:0] read_addr;
  logic           [ GATHER_DEPTH-1:0] cluster_written_r;
  logic           [ GATHER_DEPTH-1:0] single_written_r;
  logic                               read_top_r;
  logic                               read_bottom_r;
  frame_t                             read_frame_r;
  logic                               read_cluster_written_r;
  logic                               read_single_written_r;
  logic                               top_cluster_match_r;
  logic           [ MAX_CLUSTERS-1:0] top_cluster_valid_r;
  record_t        [ MAX_CLUSTERS-1:0] top_cluster_rec_r;
  logic           [  NUM_SINGLES-1:0] top_single_fire_r;
  record_t        [  NUM_SINGLES-1:0] top_single_rec_r;
  logic                               cluster_match;
  logic                               single_match;
  logic           [  FRAME_WORDS-1:0] word_valid_nxt;
  record_t        [  FRAME_WORDS-1:0] word_nxt;
  logic                               frame_valid_r;
  frame_t                             frame_r;
  logic                               frame_present_r;
  logic           [  FRAME_WORDS-1:0] word_valid_r;
  record_t        [  FRAME_WORDS-1:0] word_r;

  // Write each half-frame into the slot of its frame
  assign cluster_waddr = {i_cluster_frame[GATHER_SLOT_W-1:0], i_cluster_top};
  assign single_waddr = {i_single_frame[GATHER_SLOT_W-1:0], i_single_top};
  assign cluster_wdata = '{
          frame: i_cluster_frame,
          valid: i_cluster_rec_valid,
          rec: i_cluster_rec
      };
  assign single_wdata = '{frame: i_single_frame, fire: i_single_fire, rec: i_single_rec};

  // Read the top half, then the bottom half
  assign read_addr = i_read_valid ? {i_read_frame[GATHER_SLOT_W-1:0], 1'b1} :
      {read_frame_r[GATHER_SLOT_W-1:0], 1'b0};

  tct_ram_1r1w #(
      .DEPTH(GATHER_DEPTH),
      .WIDTH(CLUSTER_ENTRY_W)
  ) u_cluster_ram (
      .i_clk  (i_clk),
      .i_we   (i_cluster_valid),
      .i_waddr(cluster_waddr),
      .i_wdata(cluster_wdata),
      .i_re   (i_read_valid || read_top_r),
      .i_raddr(read_addr),
      .o_rdata(cluster_rdata)
  );

  tct_ram_1r1w #(
      .DEPTH(GATHER_DEPTH),
      .WIDTH(SINGLE_ENTRY_W)
  ) u_single_ram (
      .i_clk  (i_clk),
      .i_we   (i_single_valid),
      .i_waddr(single_waddr),
      .i_wdata(single_wdata),
      .i_re   (i_read_valid || read_top_r),
      .i_raddr(read_addr),
      .o_rdata(single_rdata)
  );

  // Mark entries written since reset, so that stale contents never match a tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cluster_written_r <= '0;
      single_written_r  <= '0;
    end else begin
      if (i_cluster_valid) begin
        cluster_written_r[cluster_waddr] <= 1'b1;
      end
      if (i_single_valid) begin
        single_written_r[single_waddr] <= 1'b1;
      end
    end
  end

  // Track the two reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_top_r <= 1'b0;
      read_bottom_r <= 1'b0;
    end else begin
      read_top_r <= i_read_valid;
      read_bottom_r <= read_top_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      read_frame_r <= i_read_frame;
    end
    if (i_read_valid || read_top_r) begin
      read_cluster_written_r <= cluster_written_r[read_addr];
      read_single_written_r  <= single_written_r[read_addr];
    end
  end

  // Match the tags of the entry just read
  assign cluster_match = read_cluster_written_r && (cluster_rdata.frame == read_frame_r);
  assign single_match  = read_single_written_r && (single_rdata.frame == read_frame_r);

  // Hold the top half
  always_ff @(posedge i_clk) begin
    if (read_top_r) begin
      top_cluster_match_r <= cluster_match;
      top_cluster_valid_r <= cluster_match ? cluster_rdata.valid : '0;
      top_cluster_rec_r <= cluster_rdata.rec;
      top_single_fire_r <= single_match ? single_rdata.fire : '0;
      top_single_rec_r <= single_rdata.rec;
    end
  end

  // Place the records in ring order
  always_comb begin
    word_valid_nxt = '0;
    word_nxt = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      word_valid_nxt[slot] = top_cluster_valid_r[slot];
      word_nxt[slot] = top_cluster_rec_r[slot];
      word_valid_nxt[MAX_CLUSTERS+slot] = cluster_match && cluster_rdata.valid[slot];
      word_nxt[MAX_CLUSTERS+slot] = cluster_rdata.rec[slot];
    end
    for (int unit = 0; unit < NUM_SINGLES; unit++) begin
      word_valid_nxt[SINGLE_BASE+2*unit] = top_single_fire_r[unit];
      word_nxt[SINGLE_BASE+2*unit] = top_single_rec_r[unit];
      word_valid_nxt[SINGLE_BASE+2*unit+1] = single_match && single_rdata.fire[unit];
      word_nxt[SINGLE_BASE+2*unit+1] = single_rdata.rec[unit];
    end
  end

  // Register the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= 1'b0;
    end else begin
      frame_valid_r <= read_bottom_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_bottom_r) begin
      frame_r <= read_frame_r;
      frame_present_r <= top_cluster_match_r || cluster_match;
      word_valid_r <= word_valid_nxt;
      word_r <= word_nxt;
    end
  end

  assign o_frame_valid = frame_valid_r;
  assign o_frame = frame_r;
  assign o_frame_present = frame_present_r;
  assign o_word_valid = word_valid_r;
  assign o_word = word_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Requests come at most every other cycle
  a_read_spacing :
  assert property (i_read_valid |=> !i_read_valid);

  // Records are packed from slot 0
  a_cluster_packed :
  assert property (i_cluster_valid |->
      ((i_cluster_rec_valid & (i_cluster_rec_valid + 1'b1)) == '0));

  a_cluster_known :
  assert property (!$isunknown({i_cluster_valid, i_single_valid, i_read_valid}));
`endif

endmodule
