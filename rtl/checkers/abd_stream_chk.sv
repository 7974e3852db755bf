// Stream bridge assertions
`include "abd_defines.vh"
module abd_stream_chk #(
    parameter int PW = $clog2(`ABD_STQ_MSGS) + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ls_flush,
    input logic [               `ABD_STREAMS-1:0] s_stream_valid,
    input logic [               `ABD_STREAMS-1:0] s_stream_ready,
    input logic [               `ABD_STREAMS-1:0] m_stream_valid,
    input logic [               `ABD_STREAMS-1:0] m_stream_ready,
    input logic [ `ABD_STREAMS*`ABD_STREAM_W-1:0] m_stream_data,
    input logic [             `ABD_STREAMS*3-1:0] st_tx_count,
    input logic [  `ABD_STREAMS*`ABD_WORD4_W-1:0] st_tx_slots,
    input logic [             `ABD_STREAMS*3-1:0] pk_st_take,
    input logic                                   rx_flit_valid,
    input logic [`ABD_STREAMS*`ABD_CR_FREE_W-1:0] st_rcv_free,
    input logic [     `ABD_STREAMS*`ABD_CR_W-1:0] st_rcv_used,
    // receive buffer internals, PW message pointer bits a class
    input logic [        `ABD_STREAMS*(PW+2)-1:0] slot_ptr,
    input logic [            `ABD_STREAMS*PW-1:0] rd_ptr,
    input logic [               `ABD_STREAMS-1:0] out_valid,
    input logic [             `ABD_STREAMS*2-1:0] done
);

  localparam int MW = `ABD_STREAM_W;
  localparam int SW = `ABD_WORD4_W;
  localparam int FW = `ABD_CR_FREE_W;
  localparam int RW = `ABD_CR_W;

  // Reset keeps every port quiet
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> s_stream_ready == '0 && m_stream_valid == '0 &&
                   st_tx_count == '0 && st_rcv_free == '0);

  // Flits are at least two cycles apart
  a_flit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |=> !rx_flit_valid);

  genvar c;
  generate
    for (c = 0; c < `ABD_STREAMS; c = c + 1) begin : g_class
      wire  [   2:0] count = st_tx_count[3*c+:3];
      wire  [   2:0] take = pk_st_take[3*c+:3];
      wire  [PW-1:0] used = PW'(st_rcv_used[RW*c+:RW]);
      wire  [PW+1:0] slot_at = slot_ptr[(PW+2)*c+:PW+2];
      wire  [PW-1:0] asm_at = slot_at[PW+1:2];
      wire  [PW-1:0] read_at = rd_ptr[PW*c+:PW];
      wire           pop = m_stream_valid[c] && m_stream_ready[c];

      // Previous cycle
      logic [   2:0] count_q;
      logic [   2:0] take_q;
      logic [PW-1:0] used_q;
      logic [   1:0] done_q;
      logic          pop_q;
      logic          flush_q;
      logic          live_q;
      logic          stall_q;
      logic          offer_q;
      logic [MW-1:0] data_q;
      logic [SW-1:0] slots_q;

      always_ff @(posedge clk) begin
        count_q <= count;
        take_q  <= take;
        used_q  <= used;
        done_q  <= done[2*c+:2];
        pop_q   <= pop;
        flush_q <= ls_flush;
        live_q  <= rst_n;
        stall_q <= rst_n && m_stream_valid[c] && !m_stream_ready[c];
        offer_q <= rst_n && s_stream_valid[c] && !s_stream_ready[c];
        data_q  <= m_stream_data[MW*c+:MW];
        slots_q <= st_tx_slots[SW*c+:SW];
      end

      // Slave port sources hold a message until it is taken
      a_s_hold :
      assert property (@(posedge clk) disable iff (!rst_n) offer_q |-> s_stream_valid[c]);

      // Master port handshake
      a_m_hold :
      assert property (@(posedge clk) disable iff (!rst_n) stall_q |->
                       m_stream_valid[c] && m_stream_data[MW*c+:MW] == data_q);

      // Packer offer
      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n) count <= 3'd4);
      a_take_bound :
      assert property (@(posedge clk) disable iff (!rst_n) take <= count);
      a_offer_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
                       count_q != 3'd0 && take_q == 3'd0 && !flush_q |->
                       count == count_q && st_tx_slots[SW*c+:SW] == slots_q);
      a_offer_advance :
      assert property (@(posedge clk) disable iff (!rst_n)
                       take_q != 3'd0 && take_q < count_q && !flush_q |->
                       count == count_q - take_q);

      // Credit accounting
      a_free_is_pop :
      assert property (@(posedge clk) disable iff (!rst_n) st_rcv_free[FW*c+:FW] == FW'(pop));
      a_used_bound :
      assert property (@(posedge clk) disable iff (!rst_n) used <= PW'(`ABD_STQ_MSGS));
      a_used_step :
      assert property (@(posedge clk) disable iff (!rst_n) live_q |->
                       used == used_q + PW'(done_q) - PW'(pop_q));
      a_used_sum :
      assert property (@(posedge clk) disable iff (!rst_n)
                       used == (asm_at - read_at) + PW'(out_valid[c]));

      // Buffer pointers: complete and partial messages never pass the
      // oldest one still held
      a_ram_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                       PW'(asm_at - read_at) <= PW'(`ABD_STQ_MSGS));
      a_slot_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (PW + 2)'(slot_at - {read_at, 2'b00}) <= (PW + 2)'(4 * `ABD_STQ_MSGS));
      a_out_read :
      assert property (@(posedge clk) disable iff (!rst_n) m_stream_valid[c] |-> out_valid[c]);
    end
  endgenerate

endmodule

bind abd_stream abd_stream_chk u_abd_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ls_flush(ls_flush),
    .s_stream_valid(s_stream_valid),
    .s_stream_ready(s_stream_ready),
    .m_stream_valid(m_stream_valid),
    .m_stream_ready(m_stream_ready),
    .m_stream_data(m_stream_data),
    .st_tx_count(st_tx_count),
    .st_tx_slots(st_tx_slots),
    .pk_st_take(pk_st_take),
    .rx_flit_valid(rx_flit_valid),
    .st_rcv_free(st_rcv_free),
    .st_rcv_used(st_rcv_used),
    .slot_ptr({
      g_class[3].u_rx.slot_ptr_reg,
      g_class[2].u_rx.slot_ptr_reg,
      g_class[1].u_rx.slot_ptr_reg,
      g_class[0].u_rx.slot_ptr_reg
    }),
    .rd_ptr({
      g_class[3].u_rx.rd_ptr_reg,
      g_class[2].u_rx.rd_ptr_reg,
      g_class[1].u_rx.rd_ptr_reg,
      g_class[0].u_rx.rd_ptr_reg
    }),
    .out_valid({
      g_class[3].u_rx.out_valid_reg,
      g_class[2].u_rx.out_valid_reg,
      g_class[1].u_rx.out_valid_reg,
      g_class[0].u_rx.out_valid_reg
    }),
    .done({g_class[3].u_rx.done, g_class[2].u_rx.done, g_class[1].u_rx.done, g_class[0].u_rx.done})
);
