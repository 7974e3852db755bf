// Packer copy stage: gathers the planned slots from the input buffers
//
// Every run comes from one buffer and its slots sit in that buffer in flit
// order, so we pick one buffer per run and rotate it until its entries line up
// with flit positions. Each position then takes its run's entry. The control
// run draws from the small AW and AR buffers, which get their own rotation.
`include "abd_defines.vh"
module abd_packer_copy (
    // plan
    input  wire [                 1:0] run_count,
    input  wire [             3*3-1:0] run_source,
    input  wire [             3*3-1:0] run_type,
    input  wire [             2*4-1:0] run_start,
    input  wire [                 3:0] fill,
    input  wire [                 3:0] room,
    input  wire [             7*4-1:0] source_start,
    input  wire [                 2:0] aw_count,
    input  wire [                 1:0] aw_rd_ptr,
    input  wire [                 1:0] ar_rd_ptr,
    // read pointers of the W, response and stream buffers
    input  wire [             6*4-1:0] rd_ptr,
    input  wire                        det,
    input  wire [      `ABD_DET_W-1:0] det_msg,
    input  wire [   `ABD_RELEASE_W-1:0] launch,
    // buffer contents
    input  wire [   4*`ABD_SLOT_W-1:0] aw_entries,
    input  wire [   4*`ABD_SLOT_W-1:0] ar_entries,
    input  wire [  16*`ABD_SLOT_W-1:0] w_entries,
    input  wire [                15:0] w_strobe,
    input  wire [  16*`ABD_SLOT_W-1:0] rsp_entries,
    input  wire [                15:0] rsp_rdata,
    input  wire [4*16*`ABD_SLOT_W-1:0] st_entries,
    // flit content
    output reg  [    `ABD_SLOTS_W-1:0] slots,
    output reg  [      `ABD_HDR_W-1:0] header,
    output reg  [                 3:0] payload_count
);

  localparam integer SW = `ABD_SLOT_W;
  localparam integer EW = SW + 1;
  localparam integer DEPTH = 16;
  localparam [2:0] SRC_CTRL = 3'd0;

  // Buffer entries with their payload flag on top
  wire [DEPTH*EW-1:0] w_marked;
  wire [DEPTH*EW-1:0] rsp_marked;
  wire [DEPTH*EW-1:0] st_marked  [0:3];
  genvar e;
  genvar s;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_mark
      assign w_marked[EW*e+:EW]   = {!w_strobe[e], w_entries[SW*e+:SW]};
      assign rsp_marked[EW*e+:EW] = {rsp_rdata[e], rsp_entries[SW*e+:SW]};
      for (s = 0; s < 4; s = s + 1) begin : g_stream
        assign st_marked[s][EW*e+:EW] = {1'b1, st_entries[SW*(DEPTH*s+e)+:SW]};
      end
    end
  endgenerate

  // One buffer per run, rotated so entry p sits at flit position p
  wire [DEPTH*EW-1:0] run_aligned[0:2];
  genvar r;
  genvar k;
  generate
    for (r = 0; r < 3; r = r + 1) begin : g_run
      reg  [DEPTH*EW-1:0] chosen;
      reg  [         3:0] head;
      wire [         2:0] source = run_source[3*r+:3];
      wire [         3:0] rotate = head - source_start[4*source+:4];
      wire [DEPTH*EW-1:0] stage                                     [0:4];

      // Binary select tree on the source number (1 W, 2 response, 3 to 6 streams).
      // The control run and unused runs pick something harmless, because their
      // positions are filled elsewhere.
      always @* begin
        if (source[2]) begin
          chosen = source[1] ? st_marked[3] : (source[0] ? st_marked[2] : st_marked[1]);
          head   = source[1] ? rd_ptr[4*5+:4] : (source[0] ? rd_ptr[4*4+:4] : rd_ptr[4*3+:4]);
        end else begin
          chosen = source[1] ? (source[0] ? st_marked[0] : rsp_marked) : w_marked;
          head   = source[1] ? (source[0] ? rd_ptr[4*2+:4] : rd_ptr[4*1+:4]) : rd_ptr[4*0+:4];
        end
      end

      // Rotate in four binary steps
      assign stage[0] = chosen;
      for (k = 0; k < 4; k = k + 1) begin : g_step
        assign stage[k+1] = rotate[k] ?
            {stage[k][0+:EW*(1<<k)], stage[k][DEPTH*EW-1:EW*(1<<k)]} : stage[k];
      end
      assign run_aligned[r] = stage[4];
    end
  endgenerate

  // Control run, AW messages first and then AR
  wire [3:0] ctrl_start = source_start[4*SRC_CTRL+:4];
  wire [1:0] aw_rotate = aw_rd_ptr - ctrl_start[1:0];
  wire [1:0] ar_rotate = ar_rd_ptr - ctrl_start[1:0] - aw_count[1:0];
  reg [4*SW-1:0] aw_aligned;
  reg [4*SW-1:0] ar_aligned;
  integer j;
  reg [1:0] aw_index;
  reg [1:0] ar_index;
  always @* begin
    for (j = 0; j < 4; j = j + 1) begin
      aw_index = j[1:0] + aw_rotate;
      ar_index = j[1:0] + ar_rotate;
      aw_aligned[SW*j+:SW] = aw_entries[SW*aw_index+:SW];
      ar_aligned[SW*j+:SW] = ar_entries[SW*ar_index+:SW];
    end
  end

  // Each position takes its run's entry
  reg     [   1:0] run_index;
  reg     [   2:0] position_source;
  reg     [   3:0] offset;
  reg     [EW-1:0] entry;
  reg     [   3:0] position;
  integer          p;
  always @* begin
    slots = {`ABD_SLOTS_W{1'b0}};
    payload_count = 4'd0;
    for (p = 0; p < `ABD_SLOTS; p = p + 1) begin
      position  = p[3:0];
      run_index = 2'd0;
      if (run_count == 2'd3 && position >= run_start[4+:4]) begin
        run_index = 2'd2;
      end else if (run_count >= 2'd2 && position >= run_start[0+:4]) begin
        run_index = 2'd1;
      end
      position_source = run_source[3*run_index+:3];
      offset = position - ctrl_start;
      // Fixed slices per run, so each position muxes three entries, not three runs
      if (position_source == SRC_CTRL) begin
        entry = {
          1'b1,
          ({1'b0, offset} < {2'b00, aw_count}) ? aw_aligned[SW*p[1:0]+:SW] :
                 ar_aligned[SW*p[1:0]+:SW]
        };
      end else if (run_index == 2'd2) begin
        entry = run_aligned[2][EW*p+:EW];
      end else if (run_index == 2'd1) begin
        entry = run_aligned[1][EW*p+:EW];
      end else begin
        entry = run_aligned[0][EW*p+:EW];
      end
      if (position < fill) begin
        slots[SW*p+:SW] = entry[SW-1:0];
        payload_count   = payload_count + {3'b000, entry[SW]};
      end
    end
    if (det) begin
      slots[SW*`ABD_DET_SLOT+:SW] = det_msg;
      payload_count = payload_count + 4'd1;
    end
  end

  // Run map; trailing empty slots become an idle run, or control padding in a third run
  reg [3:0] bound0;
  reg [3:0] bound1;
  reg [2:0] type0;
  reg [2:0] type1;
  reg [2:0] type2;
  always @* begin
    bound0 = room;
    bound1 = room;
    type0  = `ABD_RUN_IDLE;
    type1  = `ABD_RUN_IDLE;
    type2  = `ABD_RUN_IDLE;
    case (run_count)
      2'd1: begin
        type0 = run_type[0+:3];
        if (fill != room) begin
          bound0 = fill;
        end
      end
      2'd2: begin
        type0  = run_type[0+:3];
        type1  = run_type[3+:3];
        bound0 = run_start[0+:4];
        if (fill != room) begin
          bound1 = fill;
        end
      end
      2'd3: begin
        type0  = run_type[0+:3];
        type1  = run_type[3+:3];
        type2  = run_type[6+:3];
        bound0 = run_start[0+:4];
        bound1 = run_start[4+:4];
      end
      default: begin
      end
    endcase
    header = {`ABD_HDR_W{1'b0}};
    header[`ABD_H_KIND] = `ABD_KIND_SEQ;
    header[`ABD_H_DETP] = det;
    header[`ABD_H_RELEASE] = det ? launch : {`ABD_RELEASE_W{1'b0}};
    header[`ABD_H_RB0] = bound0;
    header[`ABD_H_RB1] = bound1;
    header[`ABD_H_RT0] = type0;
    header[`ABD_H_RT1] = type1;
    header[`ABD_H_RT2] = type2;
  end

endmodule
