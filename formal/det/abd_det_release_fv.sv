// Release buffer with a shadow queue of expected release times. Each message carries its
// arrival number, and the harness knows the full release time behind the 16-bit field.
//
// Abstractions: tm_mono has no fraction below 1/16 ns and advances by one nominal cycle
// (48 units) a cycle from any start value, and message bits other than the number are zero.
// Arrivals keep to the unit's rules: at most every other cycle, within 2,048 ns of their
// release time, none in a flush cycle, and never more than DEPTH + 1 held.
`include "abd_defines.vh"
module abd_det_release_fv #(
    parameter int DEPTH = 4,
    parameter int AW    = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ls_flush,
    input logic                       rx_det_valid,
    input logic [`ABD_DEADLINE_W-1:0] release_time,
    input logic                       rx_det_late
);

  localparam int DW = `ABD_DEADLINE_W;
  localparam int NUM_W = 8;
  localparam int SLOTS = 8;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // Time
  logic [DW-1:0] now;
  always_ff @(posedge clk) now <= now + DW'(48);

  logic [NUM_W-1:0] arrived;
  logic [NUM_W-1:0] released;
  logic [`ABD_DET_W-1:0] msg;
  always_comb begin
    msg = '0;
    msg[NUM_W-1:0] = arrived;
  end

  wire m_det_valid;
  wire [`ABD_DET_W-1:0] m_det_data;

  abd_det_release #(
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .ls_flush        (ls_flush),
      .rx_det_valid    (rx_det_valid),
      .rx_det_msg      (msg),
      .rx_det_release  (release_time[`ABD_RELEASE_W-1:0]),
      .rx_det_late     (rx_det_late),
      .tm_mono         ({20'd0, now, 12'd0}),
      .m_det_valid     (m_det_valid),
      .m_det_data      (m_det_data),
      .m_det_late      (),
      .st_det_slack_min(),
      .ev_det_late     ()
  );

  // Arrival rules
  logic arrived_last;
  wire [DW-1:0] early = now - release_time + DW'(32767);
  wire [NUM_W-1:0] held = arrived - released;

  always_ff @(posedge clk) arrived_last <= rst_n && rx_det_valid;

  always_comb begin
    if (rst_n && rx_det_valid) begin
      assume (!arrived_last);
      assume (!ls_flush);
      assume (early < DW'(65535));
      assume (held <= NUM_W'(DEPTH));
    end
  end

  // Shadow queue
  logic [DW-1:0] due[0:SLOTS-1];
  logic on_time[0:SLOTS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived  <= '0;
      released <= '0;
    end else begin
      if (rx_det_valid) begin
        arrived <= arrived + 1'b1;
        due[arrived[2:0]] <= release_time;
        on_time[arrived[2:0]] <= !rx_det_late;
      end
      if (ls_flush) begin
        released <= arrived;
      end else if (m_det_valid) begin
        released <= released + 1'b1;
      end
    end
  end

  // Never early, in arrival order
  wire [NUM_W-1:0] out_number = m_det_data[NUM_W-1:0];
  wire [DW-1:0] out_wait = now - due[out_number[2:0]];

  always_comb begin
    if (!init && rst_n && m_det_valid) begin
      assert (out_number == released);
      assert (held != '0);
      assert (!on_time[out_number[2:0]] || !out_wait[DW-1]);
    end
  end

  always_comb begin
    if (!init && rst_n) begin
      cover (m_det_valid && released == NUM_W'(3));
    end
  end

endmodule
