// Binds the checker into every tk_secded_dec
bind tk_secded_dec tk_secded_checker #(
    .DATA_W(DATA_W)
) u_secded_checker (
    .code(code),
    .data(data),
    .corrected(corrected),
    .uncorrectable(uncorrectable)
);
