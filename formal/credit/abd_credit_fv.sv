// Send credit of the credit unit against the rules of its inputs. The harness keeps, per class,
// the units the far die still owes: the buffer size from the link initialisation plus every
// unit spent, less every unit returned. A return never exceeds what is owed.
//
// Abstractions: the receive side of the unit is idle, and a flush leaves the units owed as
// they are, so that the far die may still return units after it.
`include "abd_defines.vh"
module abd_credit_fv (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ls_link_init,
    input logic                                  ls_flush,
    input logic                                  use_valid,
    input logic [ `ABD_CC_NUM*`ABD_CR_USE_W-1:0] use_units,
    input logic                                  ret_valid,
    input logic [                           2:0] ret_class,
    input logic [                           4:0] ret_count
);

  localparam int CLASSES = `ABD_CC_NUM;
  localparam int RW = `ABD_CR_W;
  localparam int UW = `ABD_CR_USE_W;
  localparam int SW = 11;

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

  wire [CLASSES*RW-1:0] cr_avail;

  abd_credit u_credit (
      .clk            (clk),
      .rst_n          (rst_n),
      .ls_link_init   (ls_link_init),
      .ls_flush       (ls_flush),
      .cr_avail       (cr_avail),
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

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      wire [SW-1:0] avail = SW'(cr_avail[RW*c+:RW]);
      wire [SW-1:0] spent = use_valid ? SW'(use_units[UW*c+:UW]) : '0;
      wire [SW-1:0] returned = (ret_valid && ret_class == c) ? SW'(ret_count) : '0;
      logic [SW-1:0] owed;

      // Input rules: spend only what is there, get back only what is owed
      always_comb begin
        if (rst_n) begin
          assume (spent <= avail);
          assume (returned <= owed);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owed <= '0;
        end else if (ls_link_init) begin
          owed <= size_of(c);
        end else if (!ls_flush) begin
          owed <= owed + spent - returned;
        end
      end

      // Credit bounds
      always_comb begin
        if (!init && rst_n) begin
          assert (avail <= size_of(c));
          assert (owed <= size_of(c));
          assert (avail + owed <= size_of(c));
        end
      end

      // Full credit reached and spent again
      always_comb begin
        if (!init && rst_n && c == `ABD_CC_AW) cover (avail == size_of(c) && spent != '0);
      end
    end
  endgenerate

endmodule
