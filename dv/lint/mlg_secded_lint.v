// SECDED code at the packet ring's width (32 data and 7 check bits), which
// no build instantiates yet, wired as a writer and a reader use it
module mlg_secded_lint #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    lint_data,
    lint_stored_check,
    lint_check,
    lint_fixed_data,
    lint_corrected,
    lint_uncorrectable
);

  input wire [DATA_W-1:0] lint_data;
  input wire [CHECK_W-1:0] lint_stored_check;
  output wire [CHECK_W-1:0] lint_check;
  output wire [DATA_W-1:0] lint_fixed_data;
  output wire lint_corrected;
  output wire lint_uncorrectable;

  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_encode (
      .enc_data (lint_data),
      .enc_check(lint_check)
  );

  mlg_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_decode (
      .dec_data         (lint_data),
      .dec_syndrome     (lint_check ^ lint_stored_check),
      .dec_fixed_data   (lint_fixed_data),
      .dec_corrected    (lint_corrected),
      .dec_uncorrectable(lint_uncorrectable)
  );

endmodule
