// Readout stream sink with backpressure

module tct_tb_stream_sink
  import tct_pkg::*;
  import tct_tb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  int                  i_cycle,
    input  logic                i_ready_hold,
    input  int                  i_seed,
    input  int                  i_backpressure,
    input  logic                i_finish,
    input  logic                i_tvalid,
    input  logic [RECORD_W-1:0] i_tdata,
    input  logic                i_tlast,
    output logic                o_tready,
    output logic                o_done
);

  localparam int REPORT_LIMIT = 10;

  event_checker event_check;
  bit loaded = 1'b0;
  int stalls = 0;
  int stall_errors = 0;
  int words = 0;
  accepts_e mode;
  int stream_handle = 0;
  int open_words = 0;
  int recorded_events = 0;

  // Draw ready from the seeded generator every cycle
  initial begin
    o_tready = 1'b0;
    o_done = 1'b0;
    event_check = new();
    mode = accepts_mode();

    // Record the stream for the check after the run, which alone checks the events of such runs
    if (mode != ACCEPTS_FILE) begin
      stream_handle = open_record("seen_stream.txt");
      if (stream_handle != 0) $fdisplay(stream_handle, "# cycle word last");
    end
    if (mode == ACCEPTS_FILE) event_check.load();
    loaded = 1'b1;
    @(negedge i_clk);
    process::self().srandom(i_seed);
    forever begin
      o_tready = $urandom_range(99) >= i_backpressure;
      if (i_ready_hold) o_tready = 1'b1;
      @(negedge i_clk);
    end
  end

  // Collect words and check each event at its last word
  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      event_check.reset();
      open_words = 0;
    end else if (i_tvalid === 1'b1 && o_tready) begin
      words++;
      if (stream_handle != 0) $fdisplay(stream_handle, "%0d %016h %b", i_cycle, i_tdata, i_tlast);
      if (mode != ACCEPTS_FILE) begin
        open_words++;
        if (i_tlast === 1'b1) begin
          recorded_events++;
          open_words = 0;
        end
      end else begin
        event_check.sample(i_tdata, i_tlast);
      end
    end
    if (i_rst_n === 1'b1 && i_tvalid === 1'b1 && !o_tready) stalls++;
    o_done <= loaded && (mode != ACCEPTS_FILE ? open_words == 0 : event_check.done());
  end

  // Hold the word while the sink stalls
  property stable_while_stalled;
    @(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_tvalid && !o_tready |=> i_tvalid && $stable(
        i_tdata
    ) && $stable(
        i_tlast
    );
  endproperty

  assert property (stable_while_stalled)
  else begin
    stall_errors++;
    if (stall_errors <= REPORT_LIMIT) begin
      $display("error: port: AXI4-Stream word changed or dropped while stalled at %0t", $time);
    end
  end

  always @(posedge i_finish) begin
    if (stream_handle != 0) $fclose(stream_handle);
    if (mode != ACCEPTS_FILE) begin
      if (open_words > 0) begin
        item_fail(ITEM_EVENT, $sformatf("event of %0d words without its last word", open_words));
      end
    end else begin
      event_check.finish();
    end
    if (stall_errors == 0) item_pass(ITEM_PORT);
    else begin
      item_fail(ITEM_PORT, $sformatf(
                "AXI4-Stream stability failed %0d times in %0d stalls", stall_errors, stalls));
    end
    $display("stream: %0d words in %0d events, %0d stalled cycles", words,
             mode == ACCEPTS_FILE ? event_check.received_events : recorded_events, stalls);
  end

endmodule
