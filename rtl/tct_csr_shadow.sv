// Shadow configuration registers

module tct_csr_shadow
  import tct_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [APB_ADDR_W-1:0] i_read_addr,
    output logic                  o_read_hit,
    output logic [APB_DATA_W-1:0] o_read_data,
    input  logic                  i_write,
    input  logic [APB_ADDR_W-1:0] i_write_addr,
    input  logic [APB_DATA_W-1:0] i_write_data,
    output cfg_t                  o_cfg
);

  // Register fields
  localparam int SINGLE_CTRL_W = 7;
  localparam int PAIR_CTRL_W = 5;
  localparam int CALIB_CTRL_W = 7;
  localparam int MULT_BOTTOM_LSB = 8;
  localparam int MULT_TOTAL_LSB = 16;
  localparam int HIST_FILTER_EN = 4;
  localparam int HIST_CRYSTAL_LSB = 16;

  // Address blocks
  localparam int WORD_SHIFT = 2;
  localparam int SINGLE_SHIFT = $clog2(SINGLE_STRIDE);
  localparam int SINGLE_BLOCK_W = APB_ADDR_W - SINGLE_SHIFT;
  localparam int PAIR_SHIFT = $clog2(PAIR_STRIDE);
  localparam int PAIR_BLOCK_W = APB_ADDR_W - PAIR_SHIFT;
  localparam int TRIG_SHIFT = $clog2(TRIG_BITS) + WORD_SHIFT;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_CTRL_OFFSET = 'h00;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_EMIN_OFFSET = 'h04;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_EMAX_OFFSET = 'h08;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_NMIN_OFFSET = 'h0C;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_XMIN_OFFSET = 'h10;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE0_OFFSET = 'h14;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE1_OFFSET = 'h18;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE2_OFFSET = 'h1C;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE3_OFFSET = 'h20;
  localparam logic [PAIR_SHIFT-1:0] PAIR_CTRL_OFFSET = 'h00;
  localparam logic [PAIR_SHIFT-1:0] PAIR_EMIN_OFFSET = 'h04;
  localparam logic [PAIR_SHIFT-1:0] PAIR_EMAX_OFFSET = 'h08;
  localparam logic [PAIR_SHIFT-1:0] PAIR_NMIN_OFFSET = 'h0C;
  localparam logic [PAIR_SHIFT-1:0] PAIR_SUM_MIN_OFFSET = 'h10;
  localparam logic [PAIR_SHIFT-1:0] PAIR_SUM_MAX_OFFSET = 'h14;
  localparam logic [PAIR_SHIFT-1:0] PAIR_DIFF_MAX_OFFSET = 'h18;
  localparam logic [PAIR_SHIFT-1:0] PAIR_EDIST_F_OFFSET = 'h1C;
  localparam logic [PAIR_SHIFT-1:0] PAIR_EDIST_THRESHOLD_OFFSET = 'h20;
  localparam logic [PAIR_SHIFT-1:0] PAIR_COPLANAR_MAX_OFFSET = 'h24;
  localparam logic [PAIR_SHIFT-1:0] PAIR_WINDOW_OFFSET = 'h28;

  typedef struct packed {
    logic                  hit;
    logic [APB_DATA_W-1:0] data;
  } lookup_t;

  localparam cfg_t CFG_RESET = cfg_reset();

  // Upper address bits of a singles or pair block
  function automatic logic [SINGLE_BLOCK_W-1:0] single_block(input int instance_id);
    return SINGLE_BLOCK_W'((int'(REG_SINGLE_BASE) + instance_id * SINGLE_STRIDE) >> SINGLE_SHIFT);
  endfunction

  function automatic logic [PAIR_BLOCK_W-1:0] pair_block(input int instance_id);
    return PAIR_BLOCK_W'((int'(REG_PAIR_BASE) + instance_id * PAIR_STRIDE) >> PAIR_SHIFT);
  endfunction

  // Each read function takes the whole configuration and reads only its own block
  /* verilator lint_off UNUSEDSIGNAL */

  // Read a register of the run, cluster, readout and trigger unit blocks
  function automatic lookup_t unit_read(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr);
    lookup_t result;
    result.hit  = 1'b1;
    result.data = '0;
    case (addr)
      REG_ALIGN_DELAY: result.data = APB_DATA_W'(cfg.run.align_delay);
      REG_LATENCY: result.data = APB_DATA_W'(cfg.run.latency);
      REG_NSAMPLES: result.data = APB_DATA_W'(cfg.cluster.nsamples);
      REG_SEED_THRESHOLD: result.data = APB_DATA_W'(cfg.cluster.seed_threshold);
      REG_HIT_WINDOW: result.data = APB_DATA_W'(cfg.cluster.hit_window);
      REG_RO_BEFORE: result.data = APB_DATA_W'(cfg.readout.before_frames);
      REG_RO_AFTER: result.data = APB_DATA_W'(cfg.readout.after_frames);
      REG_RO_WORD_LIMIT: result.data = APB_DATA_W'(cfg.readout.word_limit);
      REG_HODO_HIT_THRESHOLD: result.data = APB_DATA_W'(cfg.hodo.hit_threshold);
      REG_HODO_TILE_THRESHOLD: result.data = APB_DATA_W'(cfg.hodo.tile_threshold);
      REG_HODO_PERSIST: result.data = APB_DATA_W'(cfg.hodo.persist);
      REG_MULT_CTRL: result.data = APB_DATA_W'(cfg.mult.enable);
      REG_MULT_EMIN: result.data = APB_DATA_W'(cfg.mult.emin);
      REG_MULT_EMAX: result.data = APB_DATA_W'(cfg.mult.emax);
      REG_MULT_NMIN: result.data = APB_DATA_W'(cfg.mult.nmin);
      REG_MULT_WINDOW: result.data = APB_DATA_W'(cfg.mult.window);
      REG_MULT_MIN: begin
        result.data[MULT_HALF_W-1:0] = cfg.mult.top_min;
        result.data[MULT_BOTTOM_LSB+:MULT_HALF_W] = cfg.mult.bottom_min;
        result.data[MULT_TOTAL_LSB+:MULT_TOTAL_W] = cfg.mult.total_min;
      end
      REG_CALIB_CTRL: begin
        result.data = APB_DATA_W'({
          cfg.calib.pulser_random,
          cfg.calib.pulser_enable,
          cfg.calib.hodo_bottom_enable,
          cfg.calib.hodo_top_enable,
          cfg.calib.cosmic_bottom_enable,
          cfg.calib.cosmic_top_enable,
          cfg.calib.led_enable
        });
      end
      REG_LED_THRESHOLD: result.data = APB_DATA_W'(cfg.calib.led_threshold);
      REG_COSMIC_THRESHOLD: result.data = APB_DATA_W'(cfg.calib.cosmic_threshold);
      REG_COSMIC_WINDOW: result.data = APB_DATA_W'(cfg.calib.cosmic_window);
      REG_PULSER_STEP: result.data = cfg.calib.pulser_step;
      REG_HIST_CTRL: begin
        result.data[HIST_SHIFT_W-1:0] = cfg.hist.energy_shift;
        result.data[HIST_FILTER_EN] = cfg.hist.filter_enable;
        result.data[HIST_CRYSTAL_LSB+:XTAL_W] = cfg.hist.filter_crystal;
      end
      default: result.hit = 1'b0;
    endcase

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_TRIG_MAP_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.hit  = 1'b1;
      result.data = APB_DATA_W'(cfg.trig.map[addr[TRIG_SHIFT-1:WORD_SHIFT]]);
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_PRESCALE_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.hit  = 1'b1;
      result.data = APB_DATA_W'(cfg.trig.prescale[addr[TRIG_SHIFT-1:WORD_SHIFT]]);
    end
    return result;
  endfunction

  // Read a register of a singles instance
  function automatic lookup_t single_read(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr);
    lookup_t result;
    result = '0;
    for (int i = 0; i < NUM_SINGLES; i++) begin
      if (addr[APB_ADDR_W-1:SINGLE_SHIFT] == single_block(i)) begin
        result.hit = 1'b1;
        case (addr[SINGLE_SHIFT-1:0])
          SINGLE_CTRL_OFFSET: begin
            result.data = APB_DATA_W'({
              cfg.single[i].l1l2x_enable,
              cfg.single[i].l1l2_enable,
              cfg.single[i].l2_enable,
              cfg.single[i].l1_enable,
              cfg.single[i].pde_enable,
              cfg.single[i].xmin_enable,
              cfg.single[i].enable
            });
          end
          SINGLE_EMIN_OFFSET: result.data = APB_DATA_W'(cfg.single[i].emin);
          SINGLE_EMAX_OFFSET: result.data = APB_DATA_W'(cfg.single[i].emax);
          SINGLE_NMIN_OFFSET: result.data = APB_DATA_W'(cfg.single[i].nmin);
          SINGLE_XMIN_OFFSET: result.data = APB_DATA_W'(unsigned'(cfg.single[i].xmin));
          SINGLE_PDE0_OFFSET: result.data = cfg.single[i].pde[0];
          SINGLE_PDE1_OFFSET: result.data = cfg.single[i].pde[1];
          SINGLE_PDE2_OFFSET: result.data = cfg.single[i].pde[2];
          SINGLE_PDE3_OFFSET: result.data = cfg.single[i].pde[3];
          default: result.hit = 1'b0;
        endcase
      end
    end
    return result;
  endfunction

  // Read a register of a pair instance
  function automatic lookup_t pair_read(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr);
    lookup_t result;
    result = '0;
    for (int i = 0; i < NUM_PAIRS; i++) begin
      if (addr[APB_ADDR_W-1:PAIR_SHIFT] == pair_block(i)) begin
        result.hit = 1'b1;
        case (addr[PAIR_SHIFT-1:0])
          PAIR_CTRL_OFFSET: begin
            result.data = APB_DATA_W'({
              cfg.pair[i].coplanar_enable,
              cfg.pair[i].edist_enable,
              cfg.pair[i].diff_enable,
              cfg.pair[i].sum_enable,
              cfg.pair[i].enable
            });
          end
          PAIR_EMIN_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].emin);
          PAIR_EMAX_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].emax);
          PAIR_NMIN_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].nmin);
          PAIR_SUM_MIN_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].sum_min);
          PAIR_SUM_MAX_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].sum_max);
          PAIR_DIFF_MAX_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].diff_max);
          PAIR_EDIST_F_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].edist_f);
          PAIR_EDIST_THRESHOLD_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].edist_threshold);
          PAIR_COPLANAR_MAX_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].coplanar_max);
          PAIR_WINDOW_OFFSET: result.data = APB_DATA_W'(cfg.pair[i].window);
          default: result.hit = 1'b0;
        endcase
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Write a register of the run, cluster, readout and trigger unit blocks
  function automatic cfg_t unit_write(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr,
                                      input logic [APB_DATA_W-1:0] data);
    cfg_t result;
    result = cfg;
    case (addr)
      REG_ALIGN_DELAY: result.run.align_delay = data[ALIGN_W-1:0];
      REG_LATENCY: result.run.latency = data[LATENCY_W-1:0];
      REG_NSAMPLES: result.cluster.nsamples = data[NSAMP_W-1:0];
      REG_SEED_THRESHOLD: result.cluster.seed_threshold = data[E_W-1:0];
      REG_HIT_WINDOW: result.cluster.hit_window = data[K_W-1:0];
      REG_RO_BEFORE: result.readout.before_frames = data[WINDOW_W-1:0];
      REG_RO_AFTER: result.readout.after_frames = data[WINDOW_W-1:0];
      REG_RO_WORD_LIMIT: result.readout.word_limit = data[WORD_LIMIT_W-1:0];
      REG_HODO_HIT_THRESHOLD: result.hodo.hit_threshold = data[E_W-1:0];
      REG_HODO_TILE_THRESHOLD: result.hodo.tile_threshold = data[TILE_SUM_W-1:0];
      REG_HODO_PERSIST: result.hodo.persist = data[PERSIST_W-1:0];
      REG_MULT_CTRL: result.mult.enable = data[0];
      REG_MULT_EMIN: result.mult.emin = data[SUM_W-1:0];
      REG_MULT_EMAX: result.mult.emax = data[SUM_W-1:0];
      REG_MULT_NMIN: result.mult.nmin = data[NHIT_W-1:0];
      REG_MULT_WINDOW: result.mult.window = data[MULT_WINDOW_W-1:0];
      REG_MULT_MIN: begin
        result.mult.top_min = data[MULT_HALF_W-1:0];
        result.mult.bottom_min = data[MULT_BOTTOM_LSB+:MULT_HALF_W];
        result.mult.total_min = data[MULT_TOTAL_LSB+:MULT_TOTAL_W];
      end
      REG_CALIB_CTRL: begin
        {result.calib.pulser_random,
         result.calib.pulser_enable,
         result.calib.hodo_bottom_enable,
         result.calib.hodo_top_enable,
         result.calib.cosmic_bottom_enable,
         result.calib.cosmic_top_enable,
         result.calib.led_enable} = data[CALIB_CTRL_W-1:0];
      end
      REG_LED_THRESHOLD: result.calib.led_threshold = data[RAW_W-1:0];
      REG_COSMIC_THRESHOLD: result.calib.cosmic_threshold = data[RAW_W-1:0];
      REG_COSMIC_WINDOW: result.calib.cosmic_window = data[COSMIC_WINDOW_W-1:0];
      REG_PULSER_STEP: result.calib.pulser_step = data[PULSER_W-1:0];
      REG_HIST_CTRL: begin
        result.hist.energy_shift   = data[HIST_SHIFT_W-1:0];
        result.hist.filter_enable  = data[HIST_FILTER_EN];
        result.hist.filter_crystal = data[HIST_CRYSTAL_LSB+:XTAL_W];
      end
      default: ;
    endcase

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_TRIG_MAP_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.trig.map[addr[TRIG_SHIFT-1:WORD_SHIFT]] = data[SRC_W-1:0];
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_PRESCALE_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.trig.prescale[addr[TRIG_SHIFT-1:WORD_SHIFT]] = data[PRESCALE_W-1:0];
    end
    return result;
  endfunction

  // Write a register of a singles or pair instance
  function automatic cfg_t instance_write(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr,
                                          input logic [APB_DATA_W-1:0] data);
    cfg_t result;
    result = cfg;
    for (int i = 0; i < NUM_SINGLES; i++) begin
      if (addr[APB_ADDR_W-1:SINGLE_SHIFT] == single_block(i)) begin
        case (addr[SINGLE_SHIFT-1:0])
          SINGLE_CTRL_OFFSET: begin
            {result.single[i].l1l2x_enable,
             result.single[i].l1l2_enable,
             result.single[i].l2_enable,
             result.single[i].l1_enable,
             result.single[i].pde_enable,
             result.single[i].xmin_enable,
             result.single[i].enable} = data[SINGLE_CTRL_W-1:0];
          end
          SINGLE_EMIN_OFFSET: result.single[i].emin = data[SUM_W-1:0];
          SINGLE_EMAX_OFFSET: result.single[i].emax = data[SUM_W-1:0];
          SINGLE_NMIN_OFFSET: result.single[i].nmin = data[NHIT_W-1:0];
          SINGLE_XMIN_OFFSET: result.single[i].xmin = signed'(data[COL_W-1:0]);
          SINGLE_PDE0_OFFSET: result.single[i].pde[0] = data;
          SINGLE_PDE1_OFFSET: result.single[i].pde[1] = data;
          SINGLE_PDE2_OFFSET: result.single[i].pde[2] = data;
          SINGLE_PDE3_OFFSET: result.single[i].pde[3] = data;
          default: ;
        endcase
      end
    end

    for (int i = 0; i < NUM_PAIRS; i++) begin
      if (addr[APB_ADDR_W-1:PAIR_SHIFT] == pair_block(i)) begin
        case (addr[PAIR_SHIFT-1:0])
          PAIR_CTRL_OFFSET: begin
            {result.pair[i].coplanar_enable,
             result.pair[i].edist_enable,
             result.pair[i].diff_enable,
             result.pair[i].sum_enable,
             result.pair[i].enable} = data[PAIR_CTRL_W-1:0];
          end
          PAIR_EMIN_OFFSET: result.pair[i].emin = data[SUM_W-1:0];
          PAIR_EMAX_OFFSET: result.pair[i].emax = data[SUM_W-1:0];
          PAIR_NMIN_OFFSET: result.pair[i].nmin = data[NHIT_W-1:0];
          PAIR_SUM_MIN_OFFSET: result.pair[i].sum_min = data[PAIR_SUM_W-1:0];
          PAIR_SUM_MAX_OFFSET: result.pair[i].sum_max = data[PAIR_SUM_W-1:0];
          PAIR_DIFF_MAX_OFFSET: result.pair[i].diff_max = data[SUM_W-1:0];
          PAIR_EDIST_F_OFFSET: result.pair[i].edist_f = data[EDIST_F_W-1:0];
          PAIR_EDIST_THRESHOLD_OFFSET: result.pair[i].edist_threshold = data[SUM_W-1:0];
          PAIR_COPLANAR_MAX_OFFSET: result.pair[i].coplanar_max = data[ANGLE_W-1:0];
          PAIR_WINDOW_OFFSET: result.pair[i].window = data[K_W-1:0];
          default: ;
        endcase
      end
    end
    return result;
  endfunction

  cfg_t    shadow_r;
  cfg_t    shadow_nxt;
  lookup_t unit_lookup;
  lookup_t single_lookup;
  lookup_t pair_lookup;

  // Decode a read
  assign unit_lookup = unit_read(shadow_r, i_read_addr);
  assign single_lookup = single_read(shadow_r, i_read_addr);
  assign pair_lookup = pair_read(shadow_r, i_read_addr);

  assign o_read_hit = unit_lookup.hit || single_lookup.hit || pair_lookup.hit;
  assign o_read_data = unit_lookup.data | single_lookup.data | pair_lookup.data;

  // Apply a write
  always_comb begin
    shadow_nxt = shadow_r;
    if (i_write) begin
      shadow_nxt = unit_write(shadow_nxt, i_write_addr, i_write_data);
      shadow_nxt = instance_write(shadow_nxt, i_write_addr, i_write_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  assign o_cfg = shadow_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Blocks never overlap, so at most one lookup hits
  a_one_block :
  assert property ($onehot0({unit_lookup.hit, single_lookup.hit, pair_lookup.hit}));

  a_write_known :
  assert property (i_write |-> !$isunknown({i_write_addr, i_write_data}));

  a_stable_without_write :
  assert property (!i_write |=> $stable(o_cfg));
`endif

endmodule
