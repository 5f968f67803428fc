// outputs left undriven, the proof script makes them free in every cycle
module wrc_sova_engine #(
    parameter TAG_W   = 8,
    parameter TABLE_W = 1152
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire               in_first,
    input  wire               in_last,
    input  wire               in_known,
    input  wire [        3:0] in_state,
    input  wire [       15:0] in_history,
    input  wire [       15:0] in_sample,
    input  wire [       11:0] in_prior,
    input  wire [        1:0] in_emit,
    input  wire [  TAG_W-1:0] in_tag,
    input  wire [TABLE_W-1:0] in_table,
    output wire               out_valid,
    output wire               out_first,
    output wire               out_last,
    output wire [        1:0] out_emit,
    output wire [       11:0] out_llr,
    output wire [        1:0] out_dec,
    output wire [  TAG_W-1:0] out_tag
);
endmodule
