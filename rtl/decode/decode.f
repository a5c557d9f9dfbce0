rtl/decode/od_dec_pkg.sv
rtl/decode/od_decode_ext.sv
rtl/decode/od_decode.sv
rtl/decode/od_sb_track.sv
rtl/decode/od_scoreboard.sv
rtl/decode/od_issue.sv
rtl/decode/od_regfile.sv
rtl/decode/od_fpr_file.sv
rtl/decode/od_fp_scoreboard.sv
