// Proof harness: a bank that tmo_in leaves unlocked is neither active nor named by a beat up to stage 17.
module tmo_fv_lock (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_tx_tvalid,
    input wire [63:0] s_axis_tx_tdata,
    input wire        sync,
    input wire        tx_on,
    input wire        csr_tx_en,
    input wire        csr_bypass,
    input wire [15:0] csr_gain,
    input wire [23:0] csr_shift,
    input wire [ 7:0] csr_txon_dly,
    input wire [63:0] csr_sync_load,
    input wire        csr_push_req,
    input wire        csr_push_bank,
    input wire [63:0] csr_push_idx,
    input wire        csr_flush_host,
    input wire        eng_push_req,
    input wire        eng_push_bank,
    input wire [63:0] eng_push_idx,
    input wire        eng_push_revert,
    input wire        eng_flush
);

  `include "tmo_defs.vh"

  // The tags reach the coefficient registers at the edge that ends stage 17.
  localparam integer LAST = TMO_ST_BMUL;

  wire       in_valid_s1;
  wire [1:0] in_bank_s1;
  wire       in_active_bank;
  wire [1:0] in_bank_lock;

  tmo_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .sync             (sync),
      .tx_on            (tx_on),
      .csr_tx_en        (csr_tx_en),
      .csr_bypass       (csr_bypass),
      .csr_gain         (csr_gain),
      .csr_shift        (csr_shift),
      .csr_txon_dly     (csr_txon_dly),
      .csr_sync_load    (csr_sync_load),
      .csr_push_req     (csr_push_req),
      .csr_push_bank    (csr_push_bank),
      .csr_push_idx     (csr_push_idx),
      .csr_flush_host   (csr_flush_host),
      .in_push_done     (),
      .in_push_ok       (),
      .in_push_rej      (),
      .eng_push_req     (eng_push_req),
      .eng_push_bank    (eng_push_bank),
      .eng_push_idx     (eng_push_idx),
      .eng_push_revert  (eng_push_revert),
      .eng_flush        (eng_flush),
      .in_eng_push_done (),
      .in_eng_push_ok   (),
      .in_valid_s1      (in_valid_s1),
      .in_data_s1       (),
      .in_idx_s1        (),
      .in_bank_s1       (in_bank_s1),
      .in_byp_s1        (),
      .in_txon_s1       (),
      .in_txen_s1       (),
      .in_gap_s1        (),
      .in_sync_s1       (),
      .in_gain_s1       (),
      .in_shift_s1      (),
      .in_count         (),
      .in_active_bank   (in_active_bank),
      .in_bank_lock     (in_bank_lock),
      .in_draining      (),
      .in_swq_count     (),
      .in_swq_eng_count (),
      .in_push_busy     (),
      .in_sync_busy     (),
      .in_ev_fire       (),
      .in_ev_fire_bank  (),
      .in_ev_fire_src   (),
      .in_ev_late       (),
      .in_ev_sync_moved ()
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    assume (rst_n == started);
  end

  // BANKS NAMED BY BEATS IN STAGES 1 TO 17
  // Stages 2 to 17 carry the tags of tmo_bfg, a plain delay. Bit 2k + b of
  // the pipe is bank b named in stage k + 2.
  localparam integer DELAYED = LAST - TMO_ST_IN;

  wire [1:0] named_s1 = {in_valid_s1 & (|in_bank_s1), in_valid_s1 & ~(&in_bank_s1)};
  reg [2*DELAYED-1:0] named_pipe = {(2 * DELAYED) {1'b0}};
  reg [1:0] named_any;
  integer stage;

  always @(posedge clk) begin
    named_pipe <= {named_pipe[2*DELAYED-3:0], named_s1};
  end

  always @* begin
    named_any = named_s1;
    for (stage = 0; stage < DELAYED; stage = stage + 1) begin
      named_any = named_any | named_pipe[2*stage+:2];
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started) begin
      assert (in_bank_lock[in_active_bank]);
      assert ((named_any & ~in_bank_lock) == 2'b00);
    end
  end

endmodule
