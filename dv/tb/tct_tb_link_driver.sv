// Link record driver

module tct_tb_link_driver
  import tct_pkg::*;
  import tct_tb_pkg::*;
(
    input  logic                      i_clk,
    input  int                        i_cycle,
    input  logic                      i_finish,
    output logic      [NUM_LINKS-1:0] o_link_valid,
    output link_rec_t [NUM_LINKS-1:0] o_link_data
);

  text_reader reader;
  bit pending;
  int next_cycle;
  int next_link;
  link_rec_t next_record;

  // Fetch the next well-formed record
  function automatic void fetch();
    longint value;
    logic [63:0] hex;
    int last_cycle = next_cycle;
    pending = 1'b0;
    while (reader.next()) begin
      if (!reader.expect_fields(3)) continue;
      if (!reader.dec_field(0, value)) continue;
      next_cycle = int'(value);
      if (!reader.dec_field(1, value)) continue;
      if (value < 0 || value >= longint'(NUM_LINKS)) begin
        reader.reject($sformatf("link %0d is beyond the %0d links of the build", value, NUM_LINKS));
        continue;
      end
      next_link = int'(value);
      if (!reader.hex_field(2, hex)) continue;
      next_record = link_rec_t'(hex[$bits(link_rec_t)-1:0]);
      if (next_cycle < last_cycle) reader.reject("cycles decrease");
      pending = 1'b1;
      return;
    end
  endfunction

  initial begin
    o_link_valid = '0;
    o_link_data  = '0;
    next_cycle   = -1;
    reader       = new("links.txt");
    fetch();

    forever begin
      @(negedge i_clk);
      o_link_valid = '0;
      o_link_data  = '0;

      // Drive every record listed for this cycle
      while (pending && next_cycle <= i_cycle) begin
        if (next_cycle < i_cycle) begin
          reader.reject($sformatf("record for cycle %0d arrives late", next_cycle));
        end else if (o_link_valid[next_link]) begin
          reader.reject($sformatf("second record on link %0d in one cycle", next_link));
        end else begin
          o_link_valid[next_link] = 1'b1;
          o_link_data[next_link]  = next_record;
        end
        fetch();
      end
    end
  end

  // Check the records that lie beyond the end of the run
  always @(posedge i_finish) begin
    int unused;
    unused = 0;
    while (pending) begin
      unused++;
      fetch();
    end
    if (unused > 0) $display("links: %0d records lie beyond the end of the run", unused);
  end

endmodule
