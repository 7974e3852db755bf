// Stand-ins for the frame layer in the sideband proof. Their outputs are left undriven, so the
// solver picks them in every cycle, and the harness states which choices are legal.
module abd_sideband_rx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] bit_time,
    input  wire        sb_rx,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire        error,
    output wire        brk
);
endmodule

module abd_sideband_tx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] bit_time,
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [63:0] s_data,
    output wire        done,
    output wire        sb_tx
);
endmodule
