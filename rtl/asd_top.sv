// Soft-output MIMO sphere detector with LLR words on fixed output cycles.
module asd_top
  import asd_pkg::*;
#(
    parameter int NUM_PE = NUM_PE_MAX
) (
    input logic clk,
    input logic rst_n,

    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [          31:0] s_apb_pwdata,
    input  logic [           3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] s_apb_pprot,    // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_apb_pready,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pslverr,
    output logic                  irq,

    input logic                sym_strobe,
    input logic [  SLOT_W-1:0] sym_slot,
    input logic [SYMIDX_W-1:0] sym_index,

    input  logic                    s_axis_re_tvalid,
    output logic                    s_axis_re_tready,
    input  logic [  AXI_DATA_W-1:0] s_axis_re_tdata,
    input  logic [SYMIDX_W+K_W-1:0] s_axis_re_tuser,

    output logic                  m_axi_ch_arvalid,
    input  logic                  m_axi_ch_arready,
    output logic [    ADDR_W-1:0] m_axi_ch_araddr,
    output logic [           7:0] m_axi_ch_arlen,
    output logic [           2:0] m_axi_ch_arsize,
    output logic [           1:0] m_axi_ch_arburst,
    output logic [  AXI_ID_W-1:0] m_axi_ch_arid,
    output logic [           3:0] m_axi_ch_arcache,
    output logic [           2:0] m_axi_ch_arprot,
    input  logic                  m_axi_ch_rvalid,
    output logic                  m_axi_ch_rready,
    input  logic [AXI_DATA_W-1:0] m_axi_ch_rdata,
    input  logic [           1:0] m_axi_ch_rresp,
    input  logic                  m_axi_ch_rlast,
    input  logic [  AXI_ID_W-1:0] m_axi_ch_rid,

    output logic                      m_axis_llr_tvalid,
    input  logic                      m_axis_llr_tready,
    output logic [    AXI_DATA_W-1:0] m_axis_llr_tdata,
    output logic [  AXI_DATA_W/8-1:0] m_axis_llr_tkeep,
    output logic [1+SYMIDX_W+K_W-1:0] m_axis_llr_tuser,
    output logic                      m_axis_llr_tlast
);

  localparam int NUM_CTX = NUM_PE * CTX_PER_PE;
  localparam int CTX_W = $clog2(NUM_CTX);

  // RESET
  logic rst_sync_n;
  logic gate_sync_n;

  asd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_sync_n (rst_sync_n),
      .gate_sync_n(gate_sync_n)
  );

  // PORT GATES
  // The ports that a reset of the block alone must drop within the cycle are gated with the
  // rst_n pin itself, so that the synchronizer and the unit reset trees are off the assertion
  // path, and with the gates' copy of the synchronized reset, so that they stay low until its
  // release on a clock edge. The LLR payload comes from flops without reset and is left
  // ungated, because it would change at the release between edges.
  logic              regs_pready;
  logic [      31:0] regs_prdata;
  logic              regs_pslverr;
  logic              regs_irq;
  logic              ing_tready;
  logic              fetch_arvalid;
  logic [ADDR_W-1:0] fetch_araddr;
  logic [       7:0] fetch_arlen;
  logic              fetch_rready;
  logic              egr_tvalid;

  localparam int GATED_W = 35 + 1 + ADDR_W + 10 + 1;

  asd_port_gate #(
      .WIDTH(GATED_W)
  ) u_port_gate (
      .rst_n(rst_n),
      .rst_sync_n(gate_sync_n),
      .in({
        regs_pready,
        regs_prdata,
        regs_pslverr,
        regs_irq,
        ing_tready,
        fetch_arvalid,
        fetch_araddr,
        fetch_arlen,
        fetch_rready,
        egr_tvalid
      }),
      .out({
        s_apb_pready,
        s_apb_prdata,
        s_apb_pslverr,
        irq,
        s_axis_re_tready,
        m_axi_ch_arvalid,
        m_axi_ch_araddr,
        m_axi_ch_arlen,
        m_axi_ch_rready,
        m_axis_llr_tvalid
      })
  );

  // REGISTERS TO TIMING
  logic                                  tim_regs_commit;
  sym_cfg_t                              regs_tim_cfg;
  logic        [       LAT_W-1:0]        regs_tim_input_lead;
  logic                                  regs_tim_enable;
  logic                                  regs_tim_abort;
  logic                                  tim_regs_idle;
  logic        [NUM_SYM_TAGS-1:0]        tim_regs_live;
  logic                                  tim_regs_cfg_error;
  logic                                  tim_regs_refused;
  logic                                  tim_regs_desc_miss;
  logic                                  tim_regs_flush;
  logic                                  tim_regs_abort;
  logic                                  tim_regs_symbol;

  // TIMING BROADCAST
  cycle_t                                tim_now;
  sym_entry_t  [NUM_SYM_TAGS-1:0]        tim_sym_table;
  logic                                  tim_rot_slot_valid;
  re_slot_t                              tim_rot_slot;
  logic                                  tim_egr_slot_valid;
  re_slot_t                              tim_egr_slot;
  logic        [NUM_SYM_TAGS-1:0][K_W:0] tim_ing_expired;
  logic                                  tim_flush_valid;
  sym_tag_t                              tim_flush_tag;
  re_index_t                             tim_flush_k;
  logic                                  tim_abort;
  logic        [ 2**SYMIDX_W-1:0]        tim_ing_refused;

  // CHANNEL BINDING
  logic                                  tim_bind_valid;
  sym_tag_t                              tim_bind_tag;
  logic        [      SLOT_W-1:0]        tim_bind_slot;
  logic        [    SYMIDX_W-1:0]        tim_bind_symbol;
  logic                                  fetch_tim_bind_valid;
  logic                                  fetch_tim_bind_hit;
  logic                                  fetch_tim_bind_bank;
  logic        [             2:0]        fetch_tim_bind_layers;
  logic        [             3:0]        fetch_tim_bind_ports;
  logic                                  tim_hold_valid;
  logic                                  tim_hold_bank;

  // DESCRIPTOR QUEUE
  logic                                  regs_fetch_desc_valid;
  chan_desc_t                            regs_fetch_desc;
  logic                                  fetch_regs_desc_pop;
  logic                                  fetch_regs_desc_discard;
  logic                                  fetch_regs_axi_error;

  // CHANNEL PATH
  logic                                  fetch_store_claim_valid;
  logic                                  fetch_store_claim_bank;
  logic        [             2:0]        fetch_store_claim_layers;
  logic        [             3:0]        fetch_store_claim_ports;
  logic                                  fetch_store_claim_regularize;
  logic        [             1:0]        store_fetch_bank_busy;
  logic                                  store_fetch_written_valid;
  logic                                  store_fetch_written_bank;
  logic                                  fetch_qr_valid;
  logic                                  qr_fetch_ready;
  qr_in_t                                fetch_qr_group;
  logic                                  qr_store_valid;
  chan_group_t                           qr_store_group;

  // ROTATION
  logic                                  rot_ing_rd_valid;
  sym_tag_t                              rot_ing_rd_tag;
  re_index_t                             rot_ing_rd_k;
  logic                                  ing_rot_rd_hit;
  iq_t         [   MAX_PORTS-1:0]        ing_rot_rd_sample;
  logic                                  rot_store_rd_valid;
  logic                                  rot_store_rd_bank;
  group_t                                rot_store_rd_group;
  chan_group_t                           store_rot_rd_data;
  logic                                  store_rot_rd_group_valid;
  logic                                  store_rot_rd_regularize;
  logic        [             2:0]        store_rot_rd_layers;
  logic        [             3:0]        store_rot_rd_ports;
  logic                                  rot_store_done_valid;
  sym_tag_t                              rot_store_done_tag;
  re_index_t                             rot_store_done_k;
  logic                                  rot_disp_job_valid;
  job_t                                  rot_disp_job;
  logic                                  rot_egr_erase_valid;
  erasure_t                              rot_egr_erase;

  // SEARCH
  logic        [     NUM_CTX-1:0]        pe_disp_ctx_free;
  logic                                  disp_pe_start_valid;
  logic        [       CTX_W-1:0]        disp_pe_ctx;
  pe_start_t                             disp_pe_start;
  logic                                  disp_egr_erase_valid;
  erasure_t                              disp_egr_erase;
  logic                                  pe_llr_result_valid;
  logic                                  pe_llr_result_ready;
  result_t                               pe_llr_result;
  logic                                  pe_llr_result_fire;

  // OUTPUT
  logic                                  llr_egr_word_valid;
  llr_word_t                             llr_egr_word;
  logic                                  egr_tim_fatal;

  // COUNTER EVENTS
  logic                                  ing_regs_late;
  logic                                  ing_regs_duplicate;
  logic                                  ing_regs_sequence;
  logic                                  ing_regs_past_limit;
  logic                                  rot_regs_late_channel;
  logic                                  disp_regs_deadline_miss;
  logic                                  llr_regs_nodes_valid;
  logic        [    BUDGET_W-1:0]        llr_regs_nodes;
  logic                                  egr_regs_erasure;
  logic                                  egr_regs_drop;
  logic                                  egr_regs_word;
  logic                                  egr_regs_fatal;

  // REGISTERS
  asd_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pready           (regs_pready),
      .s_apb_prdata           (regs_prdata),
      .s_apb_pslverr          (regs_pslverr),
      .irq                    (regs_irq),
      .tim_regs_commit        (tim_regs_commit),
      .regs_tim_cfg           (regs_tim_cfg),
      .regs_tim_input_lead    (regs_tim_input_lead),
      .regs_tim_enable        (regs_tim_enable),
      .regs_tim_abort         (regs_tim_abort),
      .tim_regs_idle          (tim_regs_idle),
      .tim_regs_live          (tim_regs_live),
      .tim_regs_cfg_error     (tim_regs_cfg_error),
      .tim_regs_refused       (tim_regs_refused),
      .tim_regs_desc_miss     (tim_regs_desc_miss),
      .tim_regs_flush         (tim_regs_flush),
      .tim_regs_abort         (tim_regs_abort),
      .tim_regs_symbol        (tim_regs_symbol),
      .regs_fetch_desc_valid  (regs_fetch_desc_valid),
      .regs_fetch_desc        (regs_fetch_desc),
      .fetch_regs_desc_pop    (fetch_regs_desc_pop),
      .fetch_regs_desc_discard(fetch_regs_desc_discard),
      .fetch_regs_axi_error   (fetch_regs_axi_error),
      .ing_regs_late          (ing_regs_late),
      .ing_regs_duplicate     (ing_regs_duplicate),
      .ing_regs_sequence      (ing_regs_sequence),
      .ing_regs_past_limit    (ing_regs_past_limit),
      .rot_regs_late_channel  (rot_regs_late_channel),
      .disp_regs_deadline_miss(disp_regs_deadline_miss),
      .llr_regs_nodes_valid   (llr_regs_nodes_valid),
      .llr_regs_nodes         (llr_regs_nodes),
      .egr_regs_erasure       (egr_regs_erasure),
      .egr_regs_drop          (egr_regs_drop),
      .egr_regs_word          (egr_regs_word),
      .egr_regs_fatal         (egr_regs_fatal)
  );

  // TIMING AND ERROR CONTROL
  asd_timing #(
      .NUM_PE(NUM_PE)
  ) u_timing (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sym_strobe           (sym_strobe),
      .sym_slot             (sym_slot),
      .sym_index            (sym_index),
      .regs_tim_cfg         (regs_tim_cfg),
      .regs_tim_input_lead  (regs_tim_input_lead),
      .regs_tim_enable      (regs_tim_enable),
      .regs_tim_abort       (regs_tim_abort),
      .tim_regs_commit      (tim_regs_commit),
      .tim_regs_idle        (tim_regs_idle),
      .tim_regs_live        (tim_regs_live),
      .tim_regs_cfg_error   (tim_regs_cfg_error),
      .tim_regs_refused     (tim_regs_refused),
      .tim_regs_desc_miss   (tim_regs_desc_miss),
      .tim_regs_flush       (tim_regs_flush),
      .tim_regs_abort       (tim_regs_abort),
      .tim_regs_symbol      (tim_regs_symbol),
      .egr_tim_fatal        (egr_tim_fatal),
      .tim_bind_valid       (tim_bind_valid),
      .tim_bind_tag         (tim_bind_tag),
      .tim_bind_slot        (tim_bind_slot),
      .tim_bind_symbol      (tim_bind_symbol),
      .fetch_tim_bind_valid (fetch_tim_bind_valid),
      .fetch_tim_bind_hit   (fetch_tim_bind_hit),
      .fetch_tim_bind_bank  (fetch_tim_bind_bank),
      .fetch_tim_bind_layers(fetch_tim_bind_layers),
      .fetch_tim_bind_ports (fetch_tim_bind_ports),
      .tim_hold_valid       (tim_hold_valid),
      .tim_hold_bank        (tim_hold_bank),
      .tim_now              (tim_now),
      .tim_sym_table        (tim_sym_table),
      .tim_rot_slot_valid   (tim_rot_slot_valid),
      .tim_rot_slot         (tim_rot_slot),
      .tim_egr_slot_valid   (tim_egr_slot_valid),
      .tim_egr_slot         (tim_egr_slot),
      .tim_ing_expired      (tim_ing_expired),
      .tim_flush_valid      (tim_flush_valid),
      .tim_flush_tag        (tim_flush_tag),
      .tim_flush_k          (tim_flush_k),
      .tim_abort            (tim_abort),
      .tim_ing_refused      (tim_ing_refused)
  );

  // RE INGEST
  asd_re_ingest u_re_ingest (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axis_re_tvalid   (s_axis_re_tvalid),
      .s_axis_re_tready   (ing_tready),
      .s_axis_re_tdata    (s_axis_re_tdata),
      .s_axis_re_tuser    (s_axis_re_tuser),
      .tim_sym_table      (tim_sym_table),
      .tim_ing_expired    (tim_ing_expired),
      .tim_flush_valid    (tim_flush_valid),
      .tim_flush_tag      (tim_flush_tag),
      .tim_flush_k        (tim_flush_k),
      .tim_abort          (tim_abort),
      .tim_ing_refused    (tim_ing_refused),
      .rot_ing_rd_valid   (rot_ing_rd_valid),
      .rot_ing_rd_tag     (rot_ing_rd_tag),
      .rot_ing_rd_k       (rot_ing_rd_k),
      .ing_rot_rd_hit     (ing_rot_rd_hit),
      .ing_rot_rd_sample  (ing_rot_rd_sample),
      .ing_regs_late      (ing_regs_late),
      .ing_regs_duplicate (ing_regs_duplicate),
      .ing_regs_sequence  (ing_regs_sequence),
      .ing_regs_past_limit(ing_regs_past_limit)
  );

  // CHANNEL FETCH
  asd_chan_fetch u_chan_fetch (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .regs_fetch_desc_valid       (regs_fetch_desc_valid),
      .regs_fetch_desc             (regs_fetch_desc),
      .fetch_regs_desc_pop         (fetch_regs_desc_pop),
      .fetch_regs_desc_discard     (fetch_regs_desc_discard),
      .fetch_regs_axi_error        (fetch_regs_axi_error),
      .tim_bind_valid              (tim_bind_valid),
      .tim_bind_tag                (tim_bind_tag),
      .tim_bind_slot               (tim_bind_slot),
      .tim_bind_symbol             (tim_bind_symbol),
      .fetch_tim_bind_valid        (fetch_tim_bind_valid),
      .fetch_tim_bind_hit          (fetch_tim_bind_hit),
      .fetch_tim_bind_bank         (fetch_tim_bind_bank),
      .fetch_tim_bind_layers       (fetch_tim_bind_layers),
      .fetch_tim_bind_ports        (fetch_tim_bind_ports),
      .tim_sym_table               (tim_sym_table),
      .tim_hold_valid              (tim_hold_valid),
      .tim_hold_bank               (tim_hold_bank),
      .fetch_store_claim_valid     (fetch_store_claim_valid),
      .fetch_store_claim_bank      (fetch_store_claim_bank),
      .fetch_store_claim_layers    (fetch_store_claim_layers),
      .fetch_store_claim_ports     (fetch_store_claim_ports),
      .fetch_store_claim_regularize(fetch_store_claim_regularize),
      .store_fetch_bank_busy       (store_fetch_bank_busy),
      .store_fetch_written_valid   (store_fetch_written_valid),
      .store_fetch_written_bank    (store_fetch_written_bank),
      .fetch_qr_valid              (fetch_qr_valid),
      .qr_fetch_ready              (qr_fetch_ready),
      .fetch_qr_group              (fetch_qr_group),
      .m_axi_ch_arvalid            (fetch_arvalid),
      .m_axi_ch_arready            (m_axi_ch_arready),
      .m_axi_ch_araddr             (fetch_araddr),
      .m_axi_ch_arlen              (fetch_arlen),
      .m_axi_ch_arsize             (m_axi_ch_arsize),
      .m_axi_ch_arburst            (m_axi_ch_arburst),
      .m_axi_ch_arid               (m_axi_ch_arid),
      .m_axi_ch_arcache            (m_axi_ch_arcache),
      .m_axi_ch_arprot             (m_axi_ch_arprot),
      .m_axi_ch_rvalid             (m_axi_ch_rvalid),
      .m_axi_ch_rready             (fetch_rready),
      .m_axi_ch_rdata              (m_axi_ch_rdata),
      .m_axi_ch_rresp              (m_axi_ch_rresp),
      .m_axi_ch_rlast              (m_axi_ch_rlast),
      .m_axi_ch_rid                (m_axi_ch_rid)
  );

  // SORTED QR
  asd_qr u_qr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fetch_qr_valid(fetch_qr_valid),
      .qr_fetch_ready(qr_fetch_ready),
      .fetch_qr_group(fetch_qr_group),
      .qr_store_valid(qr_store_valid),
      .qr_store_group(qr_store_group)
  );

  // CHANNEL STORE
  asd_chan_store u_chan_store (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .qr_store_valid              (qr_store_valid),
      .qr_store_group              (qr_store_group),
      .fetch_store_claim_valid     (fetch_store_claim_valid),
      .fetch_store_claim_bank      (fetch_store_claim_bank),
      .fetch_store_claim_layers    (fetch_store_claim_layers),
      .fetch_store_claim_ports     (fetch_store_claim_ports),
      .fetch_store_claim_regularize(fetch_store_claim_regularize),
      .store_fetch_bank_busy       (store_fetch_bank_busy),
      .store_fetch_written_valid   (store_fetch_written_valid),
      .store_fetch_written_bank    (store_fetch_written_bank),
      .tim_sym_table               (tim_sym_table),
      .tim_hold_valid              (tim_hold_valid),
      .tim_hold_bank               (tim_hold_bank),
      .rot_store_rd_valid          (rot_store_rd_valid),
      .rot_store_rd_bank           (rot_store_rd_bank),
      .rot_store_rd_group          (rot_store_rd_group),
      .store_rot_rd_data           (store_rot_rd_data),
      .store_rot_rd_group_valid    (store_rot_rd_group_valid),
      .store_rot_rd_regularize     (store_rot_rd_regularize),
      .store_rot_rd_layers         (store_rot_rd_layers),
      .store_rot_rd_ports          (store_rot_rd_ports),
      .rot_store_done_valid        (rot_store_done_valid),
      .rot_store_done_tag          (rot_store_done_tag),
      .rot_store_done_k            (rot_store_done_k)
  );

  // ROTATION
  asd_rotate u_rotate (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .tim_now                 (tim_now),
      .tim_sym_table           (tim_sym_table),
      .tim_rot_slot_valid      (tim_rot_slot_valid),
      .tim_rot_slot            (tim_rot_slot),
      .rot_ing_rd_valid        (rot_ing_rd_valid),
      .rot_ing_rd_tag          (rot_ing_rd_tag),
      .rot_ing_rd_k            (rot_ing_rd_k),
      .ing_rot_rd_hit          (ing_rot_rd_hit),
      .ing_rot_rd_sample       (ing_rot_rd_sample),
      .rot_store_rd_valid      (rot_store_rd_valid),
      .rot_store_rd_bank       (rot_store_rd_bank),
      .rot_store_rd_group      (rot_store_rd_group),
      .store_rot_rd_data       (store_rot_rd_data),
      .store_rot_rd_group_valid(store_rot_rd_group_valid),
      .store_rot_rd_regularize (store_rot_rd_regularize),
      .store_rot_rd_layers     (store_rot_rd_layers),
      .store_rot_rd_ports      (store_rot_rd_ports),
      .rot_store_done_valid    (rot_store_done_valid),
      .rot_store_done_tag      (rot_store_done_tag),
      .rot_store_done_k        (rot_store_done_k),
      .rot_disp_job_valid      (rot_disp_job_valid),
      .rot_disp_job            (rot_disp_job),
      .rot_egr_erase_valid     (rot_egr_erase_valid),
      .rot_egr_erase           (rot_egr_erase),
      .rot_regs_late_channel   (rot_regs_late_channel)
  );

  // DISPATCHER
  assign pe_llr_result_fire = pe_llr_result_valid && pe_llr_result_ready;

  asd_dispatch #(
      .NUM_PE(NUM_PE)
  ) u_dispatch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .tim_now                (tim_now),
      .tim_sym_table          (tim_sym_table),
      .tim_abort              (tim_abort),
      .tim_flush_valid        (tim_flush_valid),
      .tim_flush_tag          (tim_flush_tag),
      .tim_flush_k            (tim_flush_k),
      .rot_disp_job_valid     (rot_disp_job_valid),
      .rot_disp_job           (rot_disp_job),
      .pe_disp_ctx_free       (pe_disp_ctx_free),
      .pe_llr_result_valid    (pe_llr_result_fire),
      .pe_llr_result_seq      (pe_llr_result.seq),
      .pe_llr_result_nodes    (pe_llr_result.nodes),
      .disp_pe_start_valid    (disp_pe_start_valid),
      .disp_pe_ctx            (disp_pe_ctx),
      .disp_pe_start          (disp_pe_start),
      .disp_egr_erase_valid   (disp_egr_erase_valid),
      .disp_egr_erase         (disp_egr_erase),
      .disp_regs_deadline_miss(disp_regs_deadline_miss)
  );

  // SEARCH PE ARRAY
  asd_pe_array #(
      .NUM_PE(NUM_PE)
  ) u_pe_array (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tim_now            (tim_now),
      .disp_pe_start_valid(disp_pe_start_valid),
      .disp_pe_ctx        (disp_pe_ctx),
      .disp_pe_start      (disp_pe_start),
      .pe_disp_ctx_free   (pe_disp_ctx_free),
      .tim_abort          (tim_abort),
      .tim_flush_valid    (tim_flush_valid),
      .tim_flush_tag      (tim_flush_tag),
      .tim_flush_k        (tim_flush_k),
      .pe_llr_result_valid(pe_llr_result_valid),
      .pe_llr_result_ready(pe_llr_result_ready),
      .pe_llr_result      (pe_llr_result)
  );

  // LLR UNIT
  asd_llr u_llr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tim_sym_table       (tim_sym_table),
      .pe_llr_result_valid (pe_llr_result_valid),
      .pe_llr_result       (pe_llr_result),
      .pe_llr_result_ready (pe_llr_result_ready),
      .llr_regs_nodes_valid(llr_regs_nodes_valid),
      .llr_regs_nodes      (llr_regs_nodes),
      .llr_egr_word_valid  (llr_egr_word_valid),
      .llr_egr_word        (llr_egr_word)
  );

  // TIMED EGRESS
  asd_egress u_egress (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tim_sym_table       (tim_sym_table),
      .tim_abort           (tim_abort),
      .tim_egr_slot_valid  (tim_egr_slot_valid),
      .tim_egr_slot        (tim_egr_slot),
      .llr_egr_word_valid  (llr_egr_word_valid),
      .llr_egr_word        (llr_egr_word),
      .rot_egr_erase_valid (rot_egr_erase_valid),
      .rot_egr_erase       (rot_egr_erase),
      .disp_egr_erase_valid(disp_egr_erase_valid),
      .disp_egr_erase      (disp_egr_erase),
      .m_axis_llr_tvalid   (egr_tvalid),
      .m_axis_llr_tready   (m_axis_llr_tready),
      .m_axis_llr_tdata    (m_axis_llr_tdata),
      .m_axis_llr_tkeep    (m_axis_llr_tkeep),
      .m_axis_llr_tuser    (m_axis_llr_tuser),
      .m_axis_llr_tlast    (m_axis_llr_tlast),
      .egr_tim_fatal       (egr_tim_fatal),
      .egr_regs_word       (egr_regs_word),
      .egr_regs_erasure    (egr_regs_erasure),
      .egr_regs_drop       (egr_regs_drop),
      .egr_regs_fatal      (egr_regs_fatal)
  );

endmodule
