// CRC-32 of one 124-byte flit half, as zlib.crc32 computes it, in two stages
module abd_crc32 (
    input  wire         clk,
    input  wire         enable,
    input  wire [991:0] data,
    output wire [ 31:0] crc
);

  localparam integer DATA_W = 992;
  localparam integer CHUNKS = 4;
  localparam integer CHUNK_W = 248;
  localparam [31:0] POLY = 32'hEDB8_8320;
  localparam [31:0] ONES = 32'hFFFF_FFFF;

  // Reflected shift register over bits in order, byte 0 first and LSB first
  function automatic [31:0] crc_run;
    input [31:0] state;
    input [CHUNK_W-1:0] bits;
    integer i;
    reg [31:0] s;
    begin
      s = state;
      for (i = 0; i < CHUNK_W; i = i + 1) begin
        s = (s >> 1) ^ ((s[0] ^ bits[i]) ? POLY : 32'd0);
      end
      crc_run = s;
    end
  endfunction

  function automatic [31:0] crc_zeros;
    input [31:0] state;
    input integer count;
    integer i;
    reg [31:0] s;
    begin
      s = state;
      for (i = 0; i < count; i = i + 1) begin
        s = (s >> 1) ^ (s[0] ? POLY : 32'd0);
      end
      crc_zeros = s;
    end
  endfunction

  // Row i holds the chunk bits that feed bit i, so each bit is one balanced XOR tree
  function automatic [32*CHUNK_W-1:0] chunk_matrix;
    input integer unused;
    integer i;
    integer j;
    reg [31:0] column;
    reg [32*CHUNK_W-1:0] m;
    begin
      m = {(32 * CHUNK_W) {1'b0}};
      for (j = 0; j < CHUNK_W; j = j + 1) begin
        column = crc_run(32'd0, {{(CHUNK_W - 1) {1'b0}}, 1'b1} << j);
        for (i = 0; i < 32; i = i + 1) begin
          m[CHUNK_W*i+j] = column[i];
        end
      end
      chunk_matrix = m;
    end
  endfunction

  // Row i holds the state bits that feed bit i after count zero bits
  function automatic [1023:0] zeros_matrix;
    input integer count;
    integer i;
    integer j;
    reg [31:0] column;
    reg [1023:0] m;
    begin
      m = 1024'd0;
      for (j = 0; j < 32; j = j + 1) begin
        column = crc_zeros(32'd1 << j, count);
        for (i = 0; i < 32; i = i + 1) begin
          m[32*i+j] = column[i];
        end
      end
      zeros_matrix = m;
    end
  endfunction

  function automatic [31:0] apply_matrix;
    input [1023:0] m;
    input [31:0] state;
    integer i;
    reg [31:0] r;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        r[i] = ^(m[32*i+:32] & state);
      end
      apply_matrix = r;
    end
  endfunction

  localparam [32*CHUNK_W-1:0] CHUNK = chunk_matrix(0);
  localparam [1023:0] SKIP1 = zeros_matrix(CHUNK_W);
  localparam [1023:0] SKIP2 = zeros_matrix(2 * CHUNK_W);
  localparam [1023:0] SKIP3 = zeros_matrix(3 * CHUNK_W);
  localparam [31:0] INIT_TERM = crc_zeros(ONES, DATA_W);

  // Stage 1: each chunk from a zero state
  reg [31:0] part_reg[0:CHUNKS-1];

  integer k;
  integer b;
  always @(posedge clk) begin
    if (enable) begin
      for (k = 0; k < CHUNKS; k = k + 1) begin
        for (b = 0; b < 32; b = b + 1) begin
          part_reg[k][b] <= ^(data[k*CHUNK_W+:CHUNK_W] & CHUNK[CHUNK_W*b+:CHUNK_W]);
        end
      end
    end
  end

  // Stage 2: move each chunk to the end of the half and add the initial value
  wire [31:0] moved0 = apply_matrix(SKIP3, part_reg[0]);
  wire [31:0] moved1 = apply_matrix(SKIP2, part_reg[1]);
  wire [31:0] moved2 = apply_matrix(SKIP1, part_reg[2]);

  assign crc = ~(moved0 ^ moved1 ^ moved2 ^ part_reg[3] ^ INIT_TERM);

endmodule
