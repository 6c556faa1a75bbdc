// Adaptation side: capture, alignment, LMS engine and the shared divider.
module tmo_adp #(
    parameter integer CROSS_EN = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    // observation
    input  wire        s_axis_obs_tvalid,
    output wire        s_axis_obs_tready,
    input  wire [63:0] s_axis_obs_tdata,
    // window
    input  wire        csr_adp_wr,
    input  wire        csr_adp_rd,
    input  wire [ 7:0] csr_adp_addr,
    input  wire [31:0] csr_adp_wdata,
    output wire        adp_ack,
    output wire [31:0] adp_rdata,
    output wire        adp_err,
    output wire        adp_busy,
    output wire [ 4:0] adp_events,
    input  wire        csr_gain_wr,
    // stage 1
    input  wire        in_valid_s1,
    input  wire [63:0] in_data_s1,
    input  wire [63:0] in_idx_s1,
    input  wire [ 1:0] in_bank_s1,
    input  wire [ 1:0] in_byp_s1,
    input  wire [ 1:0] in_txon_s1,
    input  wire        in_txen_s1,
    input  wire        in_gap_s1,
    input  wire        in_sync_s1,
    input  wire [23:0] in_shift_s1,
    // queue and banks
    input  wire [63:0] in_count,
    input  wire [ 1:0] in_bank_lock,
    input  wire        in_draining,
    input  wire [ 2:0] in_swq_count,
    input  wire        in_push_busy,
    input  wire        in_sync_busy,
    input  wire        in_ev_fire,
    input  wire [ 1:0] in_ev_fire_src,
    input  wire        in_ev_sync_moved,
    input  wire        in_eng_push_done,
    input  wire        in_eng_push_ok,
    output wire        eng_push_req,
    output wire        eng_push_bank,
    output wire [63:0] eng_push_idx,
    output wire        eng_push_revert,
    output wire        eng_flush,
    output wire        eng_cf_we,
    output wire        eng_cf_bank,
    output wire [ 5:0] eng_cf_addr,
    output wire [17:0] eng_cf_re,
    output wire [17:0] eng_cf_im,
    output wire        eng_cf_rd_req,
    output wire        eng_cf_rd_bank,
    output wire [ 5:0] eng_cf_rd_addr,
    input  wire        cnv_eng_rd_valid,
    input  wire [35:0] cnv_eng_rd_data
);

  // CAPTURE
  wire        lms_cap_arm;
  wire [63:0] lms_cap_start;
  wire        lms_cap_disarm;
  wire        cap_armed;
  wire        cap_running;
  wire        cap_done;
  wire        cap_reject;
  wire [ 3:0] cap_reason;
  wire        cap_error;
  wire        cap_bank;
  wire [23:0] cap_shift;
  wire [ 3:0] cap_ref_exp;
  wire [ 3:0] cap_obs_exp;
  wire        aln_ref_rd;
  wire [11:0] aln_ref_addr;
  wire [31:0] cap_ref_data;
  wire        aln_obs_rd;
  wire [11:0] aln_obs_addr;
  wire [31:0] cap_obs_data;

  // ALIGNMENT
  wire        lms_aln_start;
  wire        lms_aln_abort;
  wire [31:0] lms_power_floor;
  wire [ 7:0] lms_peak_frac;
  wire [ 1:0] lms_refine;
  wire        aln_done;
  wire        aln_reject;
  wire [ 3:0] aln_reason;
  wire [ 9:0] aln_lag;
  wire [21:0] aln_delay;
  wire [23:0] aln_ginv_re;
  wire [23:0] aln_ginv_im;
  wire [31:0] aln_pwr;
  wire        lms_str_start;
  wire        lms_str_ready;
  wire        aln_str_valid;
  wire [31:0] aln_str_x;
  wire [39:0] aln_str_e0;
  wire        aln_str_last;

  // DIVIDER
  wire        aln_div_start;
  wire [95:0] aln_div_num;
  wire [47:0] aln_div_den;
  wire        lms_div_start;
  wire [95:0] lms_div_num;
  wire [47:0] lms_div_den;
  wire        div_busy;
  wire        div_done;
  wire [47:0] div_quo;
  wire        div_sat;

  tmo_cap u_cap (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid_s1      (in_valid_s1),
      .in_data_s1       (in_data_s1),
      .in_idx_s1        (in_idx_s1),
      .in_bank_s1       (in_bank_s1),
      .in_byp_s1        (in_byp_s1),
      .in_txon_s1       (in_txon_s1),
      .in_txen_s1       (in_txen_s1),
      .in_gap_s1        (in_gap_s1),
      .in_sync_s1       (in_sync_s1),
      .in_shift_s1      (in_shift_s1),
      .in_count         (in_count),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .csr_gain_wr      (csr_gain_wr),
      .lms_cap_arm      (lms_cap_arm),
      .lms_cap_start    (lms_cap_start),
      .lms_cap_disarm   (lms_cap_disarm),
      .cap_armed        (cap_armed),
      .cap_running      (cap_running),
      .cap_done         (cap_done),
      .cap_reject       (cap_reject),
      .cap_reason       (cap_reason),
      .cap_error        (cap_error),
      .cap_bank         (cap_bank),
      .cap_shift        (cap_shift),
      .cap_ref_exp      (cap_ref_exp),
      .cap_obs_exp      (cap_obs_exp),
      .aln_ref_rd       (aln_ref_rd),
      .aln_ref_addr     (aln_ref_addr),
      .cap_ref_data     (cap_ref_data),
      .aln_obs_rd       (aln_obs_rd),
      .aln_obs_addr     (aln_obs_addr),
      .cap_obs_data     (cap_obs_data)
  );

  tmo_aln u_aln (
      .clk            (clk),
      .rst_n          (rst_n),
      .lms_aln_start  (lms_aln_start),
      .lms_aln_abort  (lms_aln_abort),
      .lms_power_floor(lms_power_floor),
      .lms_peak_frac  (lms_peak_frac),
      .lms_refine     (lms_refine),
      .cap_ref_exp    (cap_ref_exp),
      .cap_obs_exp    (cap_obs_exp),
      .aln_ref_rd     (aln_ref_rd),
      .aln_ref_addr   (aln_ref_addr),
      .cap_ref_data   (cap_ref_data),
      .aln_obs_rd     (aln_obs_rd),
      .aln_obs_addr   (aln_obs_addr),
      .cap_obs_data   (cap_obs_data),
      .aln_div_start  (aln_div_start),
      .aln_div_num    (aln_div_num),
      .aln_div_den    (aln_div_den),
      .div_done       (div_done),
      .div_quo        (div_quo),
      .div_sat        (div_sat),
      .aln_done       (aln_done),
      .aln_reject     (aln_reject),
      .aln_reason     (aln_reason),
      .aln_lag        (aln_lag),
      .aln_delay      (aln_delay),
      .aln_ginv_re    (aln_ginv_re),
      .aln_ginv_im    (aln_ginv_im),
      .aln_pwr        (aln_pwr),
      .lms_str_start  (lms_str_start),
      .lms_str_ready  (lms_str_ready),
      .aln_str_valid  (aln_str_valid),
      .aln_str_x      (aln_str_x),
      .aln_str_e0     (aln_str_e0),
      .aln_str_last   (aln_str_last)
  );

  tmo_lms #(
      .CROSS_EN(CROSS_EN)
  ) u_lms (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_adp_wr      (csr_adp_wr),
      .csr_adp_rd      (csr_adp_rd),
      .csr_adp_addr    (csr_adp_addr),
      .csr_adp_wdata   (csr_adp_wdata),
      .adp_ack         (adp_ack),
      .adp_rdata       (adp_rdata),
      .adp_err         (adp_err),
      .adp_busy        (adp_busy),
      .adp_events      (adp_events),
      .in_count        (in_count),
      .in_bank_lock    (in_bank_lock),
      .in_draining     (in_draining),
      .in_swq_count    (in_swq_count),
      .in_push_busy    (in_push_busy),
      .in_sync_busy    (in_sync_busy),
      .in_ev_fire      (in_ev_fire),
      .in_ev_fire_src  (in_ev_fire_src),
      .in_ev_sync_moved(in_ev_sync_moved),
      .in_eng_push_done(in_eng_push_done),
      .in_eng_push_ok  (in_eng_push_ok),
      .eng_push_req    (eng_push_req),
      .eng_push_bank   (eng_push_bank),
      .eng_push_idx    (eng_push_idx),
      .eng_push_revert (eng_push_revert),
      .eng_flush       (eng_flush),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(cnv_eng_rd_valid),
      .cnv_eng_rd_data (cnv_eng_rd_data),
      .lms_cap_arm     (lms_cap_arm),
      .lms_cap_start   (lms_cap_start),
      .lms_cap_disarm  (lms_cap_disarm),
      .cap_armed       (cap_armed),
      .cap_running     (cap_running),
      .cap_done        (cap_done),
      .cap_reject      (cap_reject),
      .cap_reason      (cap_reason),
      .cap_error       (cap_error),
      .cap_bank        (cap_bank),
      .cap_shift       (cap_shift),
      .lms_aln_start   (lms_aln_start),
      .lms_aln_abort   (lms_aln_abort),
      .lms_power_floor (lms_power_floor),
      .lms_peak_frac   (lms_peak_frac),
      .lms_refine      (lms_refine),
      .aln_done        (aln_done),
      .aln_reject      (aln_reject),
      .aln_reason      (aln_reason),
      .aln_lag         (aln_lag),
      .aln_delay       (aln_delay),
      .aln_ginv_re     (aln_ginv_re),
      .aln_ginv_im     (aln_ginv_im),
      .aln_pwr         (aln_pwr),
      .lms_str_start   (lms_str_start),
      .lms_str_ready   (lms_str_ready),
      .aln_str_valid   (aln_str_valid),
      .aln_str_x       (aln_str_x),
      .aln_str_e0      (aln_str_e0),
      .aln_str_last    (aln_str_last),
      .lms_div_start   (lms_div_start),
      .lms_div_num     (lms_div_num),
      .lms_div_den     (lms_div_den),
      .div_done        (div_done),
      .div_quo         (div_quo),
      .div_sat         (div_sat)
  );

  // SHARED DIVIDER
  // The sequencer never lets both clients start, so their requests are ORed.
  // Each operand is qualified by its own start, so a client may leave its
  // operands at any value between starts.
  wire        div_start = aln_div_start | lms_div_start;
  wire [95:0] div_num = ({96{aln_div_start}} & aln_div_num) | ({96{lms_div_start}} & lms_div_num);
  wire [47:0] div_den = ({48{aln_div_start}} & aln_div_den) | ({48{lms_div_start}} & lms_div_den);

  tmo_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .div_start(div_start),
      .div_num  (div_num),
      .div_den  (div_den),
      .div_busy (div_busy),
      .div_done (div_done),
      .div_quo  (div_quo),
      .div_sat  (div_sat)
  );

  // The divider's busy flag is for its bound checker.
  wire unused_div_busy = div_busy;

endmodule
