module smn_bim_mult (
    input  wire [ 7:0] a,
    input  wire        a_signed,
    input  wire [ 3:0] w,
    input  wire        w_signed,
    output wire [12:0] product
);

  localparam PRODUCT_W = 13;

  wire                        a_sign;
  wire                        w_sign;
  wire signed [PRODUCT_W-1:0] a_wide;
  wire signed [PRODUCT_W-1:0] w_wide;

  // sign control
  assign a_sign  = a_signed & a[7];
  assign w_sign  = w_signed & w[3];
  assign a_wide  = {{(PRODUCT_W - 8) {a_sign}}, a};
  assign w_wide  = {{(PRODUCT_W - 4) {w_sign}}, w};

  // every product from 255 x 15 down to 255 x -8 fits 13 bits
  assign product = a_wide * w_wide;

endmodule
