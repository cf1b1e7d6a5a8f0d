bind gal_enc gal_enc_chk u_chk (
    .*,
    .read_valid (u_out.s2_valid && u_out.advance),
    .read_buffer(u_out.s2_buffer),
    .out_stage_valid({u_out.s4_valid, u_out.s3_valid, u_out.s2_valid, u_out.s1_valid})
);
