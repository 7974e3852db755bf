// W availability in abd_packer_plan_avail.v as written
module m05_line (
    input  wire [3:0] count_value,
    input  wire [3:0] headroom,
    output wire [3:0] avail
);
  assign avail = (count_value < headroom) ? count_value : headroom;
endmodule
