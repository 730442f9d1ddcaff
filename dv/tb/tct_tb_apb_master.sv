// APB master and counter check

module tct_tb_apb_master
  import tct_pkg::*;
  import tct_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  int                    i_cycle,
    input  int                    i_run_cycles,
    input  logic                  i_finish,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr,
    output logic                  o_done
);

  localparam int WAIT_LIMIT = 64;
  localparam int SNAPSHOT_WAIT = 4;
  localparam int HIST_WAIT_STATES = 3;
  localparam int READOUT_WAIT_STATES = 1;
  localparam int READOUT_COUNTERS = 3;
  localparam logic [APB_DATA_W-1:0] MON_SNAPSHOT = 32'h1;

  typedef struct {
    int cycle;
    bit write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    bit check_data;
    bit error;
    logic [3:0] strobe;
    string source;
  } transfer_t;

  transfer_t transfers[$];
  transfer_t counters[$];
  accepts_e mode;
  int counter_handle = 0;

  // Load apb.txt
  function automatic void load_transfers();
    text_reader reader = new("apb.txt");
    transfer_t transfer;
    longint value;
    logic [63:0] hex;
    while (reader.next()) begin
      // Take an optional write strobe as a sixth field
      if (reader.fields.size() != 6 && !reader.expect_fields(5)) continue;
      if (!reader.dec_field(0, value)) continue;
      transfer.cycle = int'(value);
      if (reader.fields[1] != "W" && reader.fields[1] != "R") begin
        reader.reject("direction is not W or R");
        continue;
      end
      transfer.write = reader.fields[1] == "W";
      if (!reader.hex_field(2, hex)) continue;
      transfer.addr = hex[APB_ADDR_W-1:0];
      transfer.check_data = reader.fields[3] != "-";
      transfer.data = '0;
      if (transfer.check_data) begin
        if (!reader.hex_field(3, hex)) continue;
        transfer.data = hex[APB_DATA_W-1:0];
      end else if (transfer.write) begin
        reader.reject("write without data");
        continue;
      end
      if (!reader.dec_field(4, value)) continue;
      if (value < 0 || value > 1) reader.reject("PSLVERR is not 0 or 1");
      transfer.error  = value[0];
      transfer.strobe = transfer.write ? 4'hF : 4'h0;
      if (reader.fields.size() == 6) begin
        if (!reader.hex_field(5, hex)) continue;
        transfer.strobe = hex[3:0];
      end
      transfer.source = reader.where();
      transfers.push_back(transfer);
    end
  endfunction

  // Load expect_counters.txt as reads
  function automatic void load_counters();
    text_reader reader = new("expect_counters.txt");
    transfer_t transfer;
    logic [63:0] hex;
    while (reader.next()) begin
      if (!reader.expect_fields(2)) continue;
      if (!reader.hex_field(0, hex)) continue;
      transfer.addr = hex[APB_ADDR_W-1:0];
      if (!reader.hex_field(1, hex)) continue;
      transfer.data = hex[APB_DATA_W-1:0];
      transfer.cycle = 0;
      transfer.write = 1'b0;

      // Recorded accepts change the event counters, which the check after the run compares
      transfer.check_data = mode == ACCEPTS_FILE;
      transfer.error = 1'b0;
      transfer.strobe = 4'h0;
      transfer.source = reader.where();
      counters.push_back(transfer);
    end
  endfunction

  function automatic void idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_pstrb   = '0;
  endfunction

  // Histogram bin reads take three wait states, readout counter reads one, every other transfer none
  function automatic int expected_wait_states(transfer_t transfer);
    int rate_end;
    int energy_end;
    rate_end   = int'(MON_HIST_RATE_BASE) + 4 * NUM_XTALS;
    energy_end = int'(MON_HIST_ENERGY_BASE) + 4 * HIST_BINS;
    if (transfer.write || transfer.addr[1:0] != 2'b00) return 0;
    if (int'(transfer.addr) >= int'(MON_READOUT_BASE) &&
        int'(transfer.addr) < int'(MON_READOUT_BASE) + 4 * READOUT_COUNTERS)
      return READOUT_WAIT_STATES;
    if (int'(transfer.addr) >= int'(MON_HIST_RATE_BASE) && int'(transfer.addr) < rate_end)
      return HIST_WAIT_STATES;
    if (int'(transfer.addr) >= int'(MON_HIST_ENERGY_BASE) && int'(transfer.addr) < energy_end)
      return HIST_WAIT_STATES;
    return 0;
  endfunction

  // Run one transfer from a falling edge, return at the falling edge after it
  task automatic run(transfer_t transfer, item_e kind);
    int setup_cycle;
    int waited = 0;
    int wait_states = 0;
    bit held;
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    string problem = "";

    // Wait for the listed cycle
    while (i_cycle < transfer.cycle) begin
      idle();
      @(negedge i_clk);
    end
    setup_cycle = i_cycle;
    held = i_rst_n !== 1'b1;

    // Setup phase
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = transfer.write;
    o_paddr   = transfer.addr;
    o_pwdata  = transfer.write ? transfer.data : '0;
    o_pstrb   = transfer.strobe;
    o_pprot   = '0;
    @(negedge i_clk);

    // Access phase until ready, a transfer held over reset waiting once more after it
    o_penable = 1'b1;
    forever begin
      @(posedge i_clk);
      if (i_pready === 1'b1) break;

      // Count a transfer that meets reset in its access phase as held
      if (i_rst_n !== 1'b1) held = 1'b1;
      if (i_rst_n === 1'b1) wait_states++;
      waited++;
      if (waited > WAIT_LIMIT) break;
    end
    rdata = i_prdata;
    error = i_pslverr;
    @(negedge i_clk);
    idle();
    if (kind == ITEM_COUNTER && counter_handle != 0) begin
      $fdisplay(counter_handle, "%04h %08h", transfer.addr, rdata);
    end

    // Check the outcome
    if (waited > WAIT_LIMIT) problem = $sformatf("no PREADY after %0d cycles", WAIT_LIMIT);
    else if (wait_states != expected_wait_states(transfer) + (held ? 1 : 0)) begin
      problem = $sformatf(
          "%0d wait states%s, PREADY in cycle %0d",
          wait_states,
          held ? " after reset" : "",
          setup_cycle + waited + 1
      );
    end else if (kind == ITEM_APB && setup_cycle != transfer.cycle) begin
      problem = $sformatf("setup phase in cycle %0d", setup_cycle);
    end else if (error !== transfer.error) problem = $sformatf("PSLVERR is %b", error);
    else if (!transfer.write && transfer.check_data && rdata !== transfer.data) begin
      problem = $sformatf("read %08h, expected %08h", rdata, transfer.data);
    end
    if (problem.len() > 0) begin
      item_fail(kind, $sformatf(
                "%s %04h listed for cycle %0d (%s): %s",
                transfer.write ? "write" : "read",
                transfer.addr,
                transfer.cycle,
                transfer.source,
                problem
                ));
    end else begin
      item_pass(kind);
    end
  endtask

  initial begin
    transfer_t transfer;
    o_done   = 1'b0;
    o_paddr  = '0;
    o_pwdata = '0;
    o_pprot  = '0;
    idle();
    mode = accepts_mode();
    if (mode != ACCEPTS_FILE) begin
      counter_handle = open_record("seen_counters.txt");
      if (counter_handle != 0) $fdisplay(counter_handle, "# address value");
    end
    load_transfers();
    load_counters();
    $display("apb: %0d transfers, %0d counters", transfers.size(), counters.size());
    @(negedge i_clk);

    // Transfers in file order
    while (transfers.size() > 0) begin
      run(transfers[0], ITEM_APB);
      void'(transfers.pop_front());
    end

    // Final snapshot, then every expected counter
    transfer = '{
        cycle: i_run_cycles,
        write: 1'b1,
        addr: REG_MON_CTRL,
        data: MON_SNAPSHOT,
        check_data: 1'b1,
        error: 1'b0,
        strobe: 4'hF,
        source: "final snapshot"
    };
    run(transfer, ITEM_APB);
    repeat (SNAPSHOT_WAIT) @(negedge i_clk);
    while (counters.size() > 0) begin
      counters[0].cycle = i_cycle;
      run(counters[0], ITEM_COUNTER);
      void'(counters.pop_front());
    end
    if (counter_handle != 0) $fclose(counter_handle);
    o_done = 1'b1;
  end

  // Report what the run left undone
  always @(posedge i_finish) begin
    foreach (transfers[i]) begin
      item_fail(ITEM_APB, $sformatf("%s: transfer never completed", transfers[i].source));
    end
    foreach (counters[i]) begin
      item_fail(ITEM_COUNTER, $sformatf(
                "%s: counter %04h never read", counters[i].source, counters[i].addr));
    end
  end

endmodule
