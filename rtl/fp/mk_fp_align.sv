module mk_fp_align #(
    parameter  int FIELD_WIDTH = 77,
    localparam int SIG_WIDTH   = mk_fp_pkg::FP32_SIG_WIDTH,
    localparam int SHIFT_WIDTH = $clog2(FIELD_WIDTH + 1)
) (
    input  logic [  SIG_WIDTH-1:0] significand,
    input  logic [SHIFT_WIDTH-1:0] shift,
    input  logic                   sticky,
    output logic [FIELD_WIDTH-1:0] field
);

  logic [FIELD_WIDTH-2:0] shifted;

  // Bits that fall below the field are dropped here. The caller works out from the exponents
  // whether any were set, in parallel with the shift.
  assign shifted = (FIELD_WIDTH - 1)'(({significand, {FIELD_WIDTH{1'b0}}} >> shift) >>
                                      (SIG_WIDTH + 1));

  assign field = {shifted, sticky};

endmodule
