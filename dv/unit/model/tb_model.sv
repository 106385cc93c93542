// Record layout probe for the reference model's packers.
module tb_model;
  import asd_pkg::*;

  qr_in_t qr_in;
  chan_group_t chan_group;
  job_t job;
  pe_start_t pe_start;
  result_t result;
  llr_word_t llr_word;
  erasure_t erasure;
  sym_cfg_t sym_cfg;
  chan_desc_t chan_desc;

  initial begin
    // QR INPUT AND OUTPUT
    qr_in = '0;
    qr_in.bank = 1'b1;
    qr_in.group = 10'd613;
    qr_in.inv_noise = 16'h1234;
    qr_in.h[5][2].i = -16'sd3;
    qr_in.h[0][3].q = 16'sd77;
    qr_in.h[7][0].i = 16'sd4096;
    $display("qr_in_t %h", qr_in);

    chan_group = '0;
    chan_group.group = 10'd5;
    chan_group.r.upper[4].q = -16'sd9;
    chan_group.r.diag[1] = 16'sd300;
    chan_group.qh[2][6].i = 16'sd1000;
    chan_group.noise = 16'hbeef;
    chan_group.perm[2] = 2'd3;
    $display("chan_group_t %h", chan_group);

    // SEARCH JOB AND RESULT
    job = '0;
    job.seq = 16'hcafe;
    job.k = 12'd3275;
    job.level_mods[3] = MOD_QAM64;
    job.y[1].q = -18'sd5;
    job.r.diag[2] = 18'sd1234;
    job.r.upper[0].i = 18'sd17;
    job.bias[3] = 20'h8_0001;
    job.perm[0] = 2'd2;
    $display("job_t %h", job);

    pe_start = '0;
    pe_start.job.deadline = 32'h8000_0003;
    pe_start.job.c0 = -36'sh5_5555_5555;
    pe_start.budget = 9'd256;
    pe_start.kbest_k = 4'd8;
    $display("pe_start_t %h", pe_start);

    result = '0;
    result.erasure = 1'b1;
    result.level_mods[0] = MOD_QAM16;
    result.x_ml[3][1] = 4'd9;
    result.x_ml[0][0] = 4'd6;
    result.diff[31] = 24'h80_0001;
    result.diff[8] = 24'h00_0f00;
    result.nodes = 9'd100;
    $display("result_t %h", result);

    // OUTPUT, ERASURE AND CONFIGURATION
    llr_word = '0;
    llr_word.last = 1'b1;
    llr_word.keep = 32'h0000_00ff;
    llr_word.data[15:8] = 8'h81;
    $display("llr_word_t %h", llr_word);

    erasure = '0;
    erasure.k = 12'd7;
    erasure.reason = ERASE_SEARCH;
    $display("erasure_t %h", erasure);

    sym_cfg = '0;
    sym_cfg.layers = 3'd4;
    sym_cfg.mods[1] = MOD_QAM256;
    sym_cfg.pacing = P_DEFAULT;
    sym_cfg.llr_clip = 7'd127;
    sym_cfg.bit_order = 2'd2;
    $display("sym_cfg_t %h", sym_cfg);

    chan_desc = '0;
    chan_desc.slot = 8'd19;
    chan_desc.h_base = 32'h4000_0000;
    chan_desc.group_size = GROUP_12;
    chan_desc.regularize = 1'b1;
    $display("chan_desc_t %h", chan_desc);
    $finish;
  end

endmodule
