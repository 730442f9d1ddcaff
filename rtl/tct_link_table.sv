// Link calibration table

module tct_link_table
  import tct_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_switch,
    input  logic       [   NSAMP_W-1:0] i_nsamples,
    input  logic       [      CH_W-1:0] i_channel,
    output cal_entry_t                  o_entry,
    output logic       [   NSAMP_W-1:0] o_nsamples,
    input  logic                        i_tbl_we,
    input  logic       [      CH_W-1:0] i_tbl_index,
    input  logic       [APB_DATA_W-1:0] i_tbl_wdata,
    input  logic       [      CH_W-1:0] i_tbl_rindex,
    output logic       [APB_DATA_W-1:0] o_tbl_rdata
);

  localparam int DATA_W = GAIN_W + PED_W;
  localparam logic [NSAMP_W-1:0] NSAMPLES_AT_RESET = NSAMP_W'(1);

  logic [CH_PER_LINK-1:0]             shadow_enable_r;
  logic [CH_PER_LINK-1:0][DATA_W-1:0] shadow_data_r;
  logic [CH_PER_LINK-1:0]             active_enable_r;
  logic [CH_PER_LINK-1:0][DATA_W-1:0] active_data_r;
  logic [    NSAMP_W-1:0]             active_nsamples_r;

  // Look up the channel, in the shadow copy when the tables switch in this cycle
  always_comb begin
    if (i_switch) begin
      o_entry = {shadow_enable_r[i_channel], shadow_data_r[i_channel]};
      o_nsamples = i_nsamples;
    end else begin
      o_entry = {active_enable_r[i_channel], active_data_r[i_channel]};
      o_nsamples = active_nsamples_r;
    end
  end

  // Table enables and the sample count are reset, table data is not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_enable_r   <= '0;
      active_enable_r   <= '0;
      active_nsamples_r <= NSAMPLES_AT_RESET;
    end else begin
      if (i_tbl_we) begin
        shadow_enable_r[i_tbl_index] <= i_tbl_wdata[APB_DATA_W-1];
      end
      if (i_switch) begin
        active_enable_r   <= shadow_enable_r;
        active_nsamples_r <= i_nsamples;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_we) begin
      shadow_data_r[i_tbl_index] <= i_tbl_wdata[DATA_W-1:0];
    end
    if (i_switch) begin
      active_data_r <= shadow_data_r;
    end
  end

  assign o_tbl_rdata = {shadow_enable_r[i_tbl_rindex], shadow_data_r[i_tbl_rindex]};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Shadow and active copies agree once the tables have switched
  a_switch_copies :
  assert property (i_switch && !i_tbl_we |=> active_enable_r == shadow_enable_r);

  a_switch_known :
  assert property (!$isunknown({i_switch, i_tbl_we}));

  a_table_write_known :
  assert property (i_tbl_we |-> !$isunknown({i_tbl_index, i_tbl_wdata}));
`endif

endmodule
