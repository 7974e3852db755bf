// Line 334 of abd_packer.v as written
module m05_line (
    input  wire [4:0] count_value,
    input  wire [4:0] credit_value,
    output wire [4:0] avail
);
  assign avail = (count_value < credit_value) ? count_value : credit_value;
endmodule
