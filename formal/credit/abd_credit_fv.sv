// Credit loop: a send-side credit unit and the far receive-side unit, with the far receive
// buffers and both flit directions reduced to per-class unit counts.
//
// Abstraction: a flit direction is a counter of units in flight per class. Any part of it
// arrives in any cycle, so every delay and batching of in-order flits is covered. A link
// initialisation or flush takes both dies at once and loses what is in flight, as the flit
// layer restarts. Everything the far die holds is one unit per entry (rcv_used).
`include "abd_defines.vh"
module abd_credit_fv (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ls_link_init,
    input logic                                   ls_flush,
    input logic                                   use_valid,
    input logic [  `ABD_CC_NUM*`ABD_CR_USE_W-1:0] use_units,
    input logic [      `ABD_CC_NUM*`ABD_CR_W-1:0] arrive_units,
    input logic [`ABD_CC_NUM*`ABD_CR_FREE_W-1:0] free_units,
    input logic                                   take,
    input logic                                   ret_valid,
    input logic [                            2:0] ret_class,
    input logic [                            4:0] ret_count
);

  localparam int CLASSES = `ABD_CC_NUM;
  localparam int RW = `ABD_CR_W;
  localparam int UW = `ABD_CR_USE_W;
  localparam int FW = `ABD_CR_FREE_W;
  localparam int SW = 16;

  function automatic logic [SW-1:0] size_of(int cls);
    case (cls)
      `ABD_CC_AW:   return `ABD_AWQ_DEPTH;
      `ABD_CC_AR:   return `ABD_ARQ_DEPTH;
      `ABD_CC_DATA: return `ABD_WBUF_SLOTS;
      `ABD_CC_RSP:  return `ABD_RSP_SLOTS;
      default:      return `ABD_STQ_MSGS;
    endcase
  endfunction

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  wire restart = ls_link_init || ls_flush;

  // Send side
  wire [CLASSES*RW-1:0] send_avail;

  abd_credit u_send (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .cr_avail       (send_avail),
      .pk_cr_use_valid(use_valid),
      .pk_cr_use      (use_units),
      .rx_cr_ret_valid(ret_valid),
      .rx_cr_ret_class(ret_class),
      .rx_cr_ret_count(ret_count),
      .rcv_free       ('0),
      .rcv_used       ('0),
      .cr_ret_valid   (),
      .cr_ret_class   (),
      .cr_ret_count   (),
      .pk_cr_ret_take (1'b0)
  );

  // Far receive side
  logic [CLASSES*RW-1:0] held_flat;
  wire                   offer_valid;
  wire  [           2:0] offer_class;
  wire  [           4:0] offer_count;

  abd_credit u_recv (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .cr_avail       (),
      .pk_cr_use_valid(1'b0),
      .pk_cr_use      ('0),
      .rx_cr_ret_valid(1'b0),
      .rx_cr_ret_class(3'd0),
      .rx_cr_ret_count(5'd0),
      .rcv_free       (free_units),
      .rcv_used       (held_flat),
      .cr_ret_valid   (offer_valid),
      .cr_ret_class   (offer_class),
      .cr_ret_count   (offer_count),
      .pk_cr_ret_take (take)
  );

  // Input rules of the credit unit
  always_comb begin
    if (rst_n) begin
      assume (!take || offer_valid);
      assume (!ret_valid || ret_count != 5'd0);
    end
  end

  // A link that is restarting carries nothing
  always_comb begin
    if (restart) begin
      assume (!use_valid && !take && !ret_valid);
    end
  end

  logic [SW-1:0] send_ret_flight[0:CLASSES-1];

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire [SW-1:0] avail = SW'(send_avail[RW*c+:RW]);
      wire [SW-1:0] spent = use_valid ? SW'(use_units[UW*c+:UW]) : '0;
      wire [SW-1:0] arrive = SW'(arrive_units[RW*c+:RW]);
      wire [SW-1:0] freed = SW'(free_units[FW*c+:FW]);
      wire [SW-1:0] pending = SW'(u_recv.pending_reg[RW*c+:RW]);
      wire [SW-1:0] returned = (ret_valid && ret_class == c) ? SW'(ret_count) : '0;
      wire [SW-1:0] taken = (take && offer_class == c) ? SW'(offer_count) : '0;
      logic [SW-1:0] use_flight;
      logic [SW-1:0] ret_flight;
      logic [SW-1:0] held;

      assign held_flat[RW*c+:RW] = held[RW-1:0];
      assign send_ret_flight[c] = ret_flight;

      // Packer spends only what it has, far buffer frees only what it holds
      always_comb begin
        if (rst_n) begin
          assume (spent <= avail);
          assume (arrive <= use_flight);
          assume (freed <= held);
          assume (returned <= ret_flight);
          if (restart) assume (arrive == '0);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          use_flight <= '0;
          ret_flight <= '0;
          held       <= '0;
        end else begin
          use_flight <= restart ? '0 : use_flight + spent - arrive;
          ret_flight <= restart ? '0 : ret_flight + taken - returned;
          held       <= held + arrive - freed;
        end
      end

      wire [SW-1:0] total = avail + use_flight + held + pending + ret_flight;

      // Credit bounds
      always_comb begin
        if (!init && rst_n) begin
          assert (avail <= size_of(c));
          assert (held <= size_of(c));
          assert (pending <= size_of(c));
          assert (use_flight <= size_of(c));
          assert (ret_flight <= size_of(c));
          assert (total <= size_of(c));
        end
      end
    end
  endgenerate

  // The offer never names more than waits
  logic [SW-1:0] offer_waiting;
  always_comb begin
    offer_waiting = '0;
    for (int k = 0; k < CLASSES; k++) begin
      if (offer_class == k) offer_waiting = SW'(u_recv.pending_reg[RW*k+:RW]);
    end
  end
  always_comb begin
    if (!init && rst_n && offer_valid) begin
      assert (offer_count != 5'd0);
      assert (SW'(offer_count) <= offer_waiting);
    end
  end

endmodule
