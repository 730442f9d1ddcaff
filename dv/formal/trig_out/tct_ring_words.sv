// Ring entries for the proof

module tct_ring_words #(
    parameter int WIDTH = 8
) (
    input  logic [WIDTH-1:0]            i_word0,
    input  logic [WIDTH-1:0]            i_word1,
    input  logic [WIDTH-1:0]            i_word2,
    input  logic [WIDTH-1:0]            i_word3,
    input  logic [WIDTH-1:0]            i_word4,
    input  logic [WIDTH-1:0]            i_word5,
    input  logic [WIDTH-1:0]            i_word6,
    input  logic [WIDTH-1:0]            i_word7,
    output logic [      7:0][WIDTH-1:0] o_words
);

  assign o_words = {i_word7, i_word6, i_word5, i_word4, i_word3, i_word2, i_word1, i_word0};

endmodule

// Name the eight entries of the formal build's ring, which the harness cannot reach in the RAM array
bind tct_ram_1p tct_ring_words #(
    .WIDTH(WIDTH)
) u_words (
    .i_word0(g_flops.mem_r[0]),
    .i_word1(g_flops.mem_r[1]),
    .i_word2(g_flops.mem_r[2]),
    .i_word3(g_flops.mem_r[3]),
    .i_word4(g_flops.mem_r[4]),
    .i_word5(g_flops.mem_r[5]),
    .i_word6(g_flops.mem_r[6]),
    .i_word7(g_flops.mem_r[7]),
    .o_words()
);
