// Thame-CTP top-level testbench

module tb_top;

  import tct_pkg::*;
  import tct_tb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int WATCHDOG_MARGIN = 20000;
  localparam int DRAIN_CYCLES = 200;
  localparam int PROGRESS_CYCLES = 1000;
  localparam int REPORT_LIMIT = 10;

  typedef struct {
    int cycle;
    int length;
    bit failed;
  } reset_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic block_rst_n = 1'b0;
  logic ready_hold = 1'b1;
  int cycle = -RESET_CYCLES;
  int run_cycles = 0;
  int seed = 1;
  int backpressure = 0;
  int margin = WATCHDOG_MARGIN;
  logic finish = 1'b0;
  reset_t resets[$];
  int unknown_outputs = 0;

  // Block ports
  logic sync_valid;
  logic [FRAME_W-1:0] sync_frame;
  logic [NUM_LINKS-1:0] link_valid;
  link_rec_t [NUM_LINKS-1:0] link_data;
  logic trig_valid;
  logic [TRIG_BITS-1:0] trig_word;
  logic [FRAME_W-1:0] trig_frame;
  logic trig_late;
  logic l1a_valid;
  logic [FRAME_W-1:0] l1a_frame;
  logic busy;
  logic axis_tvalid;
  logic [RECORD_W-1:0] axis_tdata;
  logic axis_tlast;
  logic axis_tready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic apb_done;
  logic trigger_done;
  logic stream_done;

  // Inputs change at the falling edge and outputs are sampled at the rising edge, so that
  // combinational outputs such as o_pready settle before they are sampled
  always #1 clk = ~clk;

  // Count cycles from the end of the initial reset
  always @(posedge clk) cycle <= cycle + 1;

  // Read the run parameters
  initial begin
    text_reader reader;
    longint value;
    bit have_cycles;
    have_cycles = 1'b0;
    if (!$test$plusargs("dir=")) begin
      item_fail(ITEM_INPUT, "no +dir=FOLDER given");
    end
    void'($value$plusargs("margin=%d", margin));
    reader = new("params.txt");
    while (reader.next()) begin
      accepts_e mode;
      if (!reader.expect_fields(2)) continue;
      if (reader.fields[0] == "ACCEPTS") begin
        if (!accepts_key_value(reader.fields[1], mode))
          reader.reject("ACCEPTS is not FILE, RECORD or BUSY");
        continue;
      end
      if (!reader.dec_field(1, value)) continue;
      case (reader.fields[0])
        "CYCLES": begin
          run_cycles  = int'(value);
          have_cycles = 1'b1;
        end
        "SEED": seed = int'(value);
        "BACKPRESSURE": begin
          backpressure = int'(value);
          if (value < 0 || value > 100) reader.reject("BACKPRESSURE is not a percentage");
        end
        "ACCEPT_FIRST", "ACCEPT_LAST", "WINDOW_RULE": ;
        default: $display("note: %s: key %s is not used", reader.where(), reader.fields[0]);
      endcase
    end
    if (!have_cycles) item_fail(ITEM_INPUT, "params.txt gives no CYCLES");
    $display("run: %0d cycles, seed %0d, backpressure %0d%%", run_cycles, seed, backpressure);

    // Initial reset, then the listed ones
    resets.push_back('{cycle: -RESET_CYCLES, length: RESET_CYCLES, failed: 1'b0});
    reader = new("reset.txt");
    while (reader.next()) begin
      reset_t entry;
      if (!reader.expect_fields(2)) continue;
      if (!reader.dec_field(0, value)) continue;
      entry.cycle = int'(value);
      if (!reader.dec_field(1, value)) continue;
      entry.length = int'(value);
      entry.failed = 1'b0;
      if (entry.cycle < 0 || entry.length < 1) begin
        reader.reject("reset outside the run or without length");
        continue;
      end
      resets.push_back(entry);
    end
    $display("run: %0d resets after the initial one", resets.size() - 1);
  end

  function automatic bit in_reset(int at);
    foreach (resets[i]) begin
      if (at >= resets[i].cycle && at < resets[i].cycle + resets[i].length) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The block is in reset RESET_PIN_DELAY cycles after the pin
  function automatic bit block_in_reset(int at);
    return in_reset(at - RESET_PIN_DELAY);
  endfunction

  // Drive the reset for each cycle
  always @(negedge clk) rst_n = !in_reset(cycle);

  // Follow the block's reset, and hold TREADY high in reset and in the first cycle after it
  always @(cycle) begin
    block_rst_n = !block_in_reset(cycle);
    ready_hold  = block_in_reset(cycle) || block_in_reset(cycle - 1);
  end

  // Link, sync and accept stimulus
  tct_tb_link_driver u_links (
      .i_clk       (clk),
      .i_cycle     (cycle),
      .i_finish    (finish),
      .o_link_valid(link_valid),
      .o_link_data (link_data)
  );

  tct_tb_pulse_driver #(
      .FILE_NAME("sync.txt")
  ) u_sync (
      .i_clk  (clk),
      .i_cycle(cycle),
      .o_valid(sync_valid),
      .o_frame(sync_frame)
  );

  tct_tb_accept_driver u_l1a (
      .i_clk       (clk),
      .i_rst_n     (block_rst_n),
      .i_cycle     (cycle),
      .i_finish    (finish),
      .i_busy      (busy),
      .i_trig_valid(trig_valid),
      .i_trig_frame(trig_frame),
      .o_valid     (l1a_valid),
      .o_frame     (l1a_frame)
  );

  // Register bus
  tct_tb_apb_master u_apb (
      .i_clk       (clk),
      .i_rst_n     (block_rst_n),
      .i_cycle     (cycle),
      .i_run_cycles(run_cycles),
      .i_finish    (finish),
      .o_psel      (psel),
      .o_penable   (penable),
      .o_pwrite    (pwrite),
      .o_paddr     (paddr),
      .o_pwdata    (pwdata),
      .o_pstrb     (pstrb),
      .o_pprot     (pprot),
      .i_prdata    (prdata),
      .i_pready    (pready),
      .i_pslverr   (pslverr),
      .o_done      (apb_done)
  );

  // Output sinks
  tct_tb_trigger_sink u_trigger (
      .i_clk       (clk),
      .i_cycle     (cycle),
      .i_run_cycles(run_cycles),
      .i_finish    (finish),
      .i_valid     (trig_valid),
      .i_frame     (trig_frame),
      .i_word      (trig_word),
      .i_late      (trig_late),
      .o_done      (trigger_done)
  );

  tct_tb_stream_sink u_stream (
      .i_clk         (clk),
      .i_rst_n       (block_rst_n),
      .i_cycle       (cycle),
      .i_ready_hold  (ready_hold),
      .i_seed        (seed),
      .i_backpressure(backpressure),
      .i_finish      (finish),
      .i_tvalid      (axis_tvalid),
      .i_tdata       (axis_tdata),
      .i_tlast       (axis_tlast),
      .o_tready      (axis_tready),
      .o_done        (stream_done)
  );

  tct_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sync_valid (sync_valid),
      .i_sync_frame (sync_frame),
      .i_link_valid (link_valid),
      .i_link_data  (link_data),
      .o_trig_valid (trig_valid),
      .o_trig_word  (trig_word),
      .o_trig_frame (trig_frame),
      .o_trig_late  (trig_late),
      .i_l1a_valid  (l1a_valid),
      .i_l1a_frame  (l1a_frame),
      .o_busy       (busy),
      .o_axis_tvalid(axis_tvalid),
      .o_axis_tdata (axis_tdata),
      .o_axis_tlast (axis_tlast),
      .i_axis_tready(axis_tready),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq)
  );

  // Flag unknown outputs, data only where its valid qualifies it
  function automatic string unknown_output_names();
    string names = "";
    if ($isunknown(trig_valid)) names = {names, " o_trig_valid"};
    if ($isunknown(busy)) names = {names, " o_busy"};
    if ($isunknown(axis_tvalid)) names = {names, " o_axis_tvalid"};
    if ($isunknown(pready)) names = {names, " o_pready"};
    if ($isunknown(irq)) names = {names, " o_irq"};
    if (trig_valid === 1'b1 && $isunknown({trig_word, trig_frame, trig_late})) begin
      names = {names, " o_trig_word/frame/late"};
    end
    if (axis_tvalid === 1'b1 && $isunknown({axis_tdata, axis_tlast})) begin
      names = {names, " o_axis_tdata/tlast"};
    end
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      if ($isunknown(pslverr)) names = {names, " o_pslverr"};
      if (!pwrite && $isunknown(prdata)) names = {names, " o_prdata"};
    end
    return names;
  endfunction

  // Check the outputs in every cycle in reset, and those that stay low in the first cycle after it
  function automatic void check_reset_values(int at);
    foreach (resets[i]) begin
      int first = resets[i].cycle + RESET_PIN_DELAY;
      int after = resets[i].cycle + resets[i].length + RESET_PIN_DELAY;
      if (at < first || at > after) continue;
      if (trig_valid !== 1'b0 || axis_tvalid !== 1'b0 || busy !== 1'b0 || irq !== 1'b0 ||
          (at < after && (pready !== 1'b0 || pslverr !== 1'b0))) begin
        if (!resets[i].failed) begin
          $display(
              "error: port: cycle %0d, reset of cycle %0d: trig_valid %b axis_tvalid %b busy %b irq %b pready %b pslverr %b",
              at, resets[i].cycle, trig_valid, axis_tvalid, busy, irq, pready, pslverr);
        end
        resets[i].failed = 1'b1;
      end
    end
  endfunction

  // Watch the outputs and report progress
  always @(posedge clk) begin
    string names;
    check_reset_values(cycle);
    if (cycle >= 0) begin
      names = unknown_output_names();
      if (names.len() > 0) begin
        unknown_outputs++;
        if (unknown_outputs <= REPORT_LIMIT) begin
          $display("error: port: cycle %0d: unknown%s", cycle, names);
        end
      end
    end
    if (cycle > 0 && cycle % PROGRESS_CYCLES == 0) begin
      $display("cycle %0d: %s", cycle, tally_text());
    end
  end

  // Measure late words against the releases of their frame and of frame + 4
  // A late word leaves as soon as it is ready, so these are bounds on the trigger latency.
  int release_cycle[int];
  int late_after_frame = -1;
  int late_after_close = -1;
  int late_measured = 0;

  // A netlist keeps no unit hierarchy, so a gate-level run measures no release cycles
  always @(posedge clk) begin
    int frame;
`ifndef TCT_GATE_LEVEL
    if (block_rst_n && u_dut.u_timebase.o_rel_valid) begin
      release_cycle[int'(u_dut.u_timebase.o_rel_frame)] = cycle;
    end
`endif
    if (block_rst_n && trig_valid && trig_late) begin
      frame = int'(trig_frame);
      if (release_cycle.exists(frame) && release_cycle.exists((frame + 4) % 65536)) begin
        late_measured++;
        late_after_frame = max_int(late_after_frame, cycle - release_cycle[frame]);
        late_after_close = max_int(late_after_close, cycle - release_cycle[(frame+4)%65536]);
      end
    end
  end

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // End the run when every check is done, or at the watchdog
  initial begin
    bit watchdog;
    watchdog = 1'b0;
    @(negedge clk);
    forever begin
      @(posedge clk);
      if (cycle >= run_cycles && apb_done && trigger_done && stream_done) break;
      if (cycle > run_cycles + margin) begin
        watchdog = 1'b1;
        break;
      end
    end
    if (watchdog) begin
      item_fail(ITEM_RUN, $sformatf("watchdog at cycle %0d, %0d cycles past the run", cycle, margin
                ));
    end else begin
      $display("run: every check done at cycle %0d, draining %0d cycles", cycle, DRAIN_CYCLES);
      repeat (DRAIN_CYCLES) @(posedge clk);
    end
    finish = 1'b1;
    @(negedge clk);

    // One item per reset and for unknown outputs
    foreach (resets[i]) begin
      if (resets[i].failed) begin
        item_fail(ITEM_PORT, $sformatf(
                  "outputs not held low by the reset of cycle %0d", resets[i].cycle));
      end else begin
        item_pass(ITEM_PORT);
      end
    end
    if (unknown_outputs > 0) begin
      item_fail(ITEM_PORT, $sformatf("unknown outputs in %0d cycles", unknown_outputs));
    end else begin
      item_pass(ITEM_PORT);
    end
    if (total_passed() + total_failed() == 0) item_fail(ITEM_RUN, "nothing was checked");

    if (late_measured > 0) begin
      $display(
          "measure: %0d late words, each left at most %0d cycles after its frame's release and %0d after the release of frame + 4",
          late_measured, late_after_frame, late_after_close);
    end
    $display("result: %s", tally_text());
    $display("%0d passed, %0d failed", total_passed(), total_failed());
    if (total_failed() > 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
