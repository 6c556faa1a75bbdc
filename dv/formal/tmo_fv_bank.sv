// Proof harness: every sample takes all its coefficients from the bank its tag names, unchanged by writes.
module tmo_fv_bank #(
    parameter integer TERMS = 2
) (
    input wire        clk,
    input wire        rst_n,
    input wire        valid_s1,
    input wire [ 1:0] bank_s1,
    input wire [ 1:0] in_bank_lock,
    input wire        csr_cf_we,
    input wire        csr_cf_bank,
    input wire [ 5:0] csr_cf_addr,
    input wire        csr_cf_im,
    input wire [17:0] csr_cf_data,
    input wire        csr_cf_rd_req,
    input wire        csr_cf_rd_bank,
    input wire [ 5:0] csr_cf_rd_addr,
    input wire        csr_cf_rd_im,
    input wire        eng_cf_we,
    input wire        eng_cf_bank,
    input wire [ 5:0] eng_cf_addr,
    input wire [17:0] eng_cf_re,
    input wire [17:0] eng_cf_im,
    input wire        eng_cf_rd_req,
    input wire        eng_cf_rd_bank,
    input wire [ 5:0] eng_cf_rd_addr
);

  `include "tmo_defs.vh"

  localparam integer LANES = TMO_LANES;
  localparam integer C_W = TMO_COEF_W;
  localparam integer G_W = TMO_GSUM_W;
  localparam integer CSLOT_W = TMO_CSLOT_W;
  localparam integer BANK_W = TERMS * CSLOT_W;
  localparam integer DELAYED = TMO_ST_BMUL - TMO_ST_IN;  // stages 2 to 17

  wire [LANES*BANK_W-1:0] coef_s18;
  reg  [DELAYED*LANES-1:0] tag_pipe;
  reg  [DELAYED-1:0] valid_pipe;
  wire [LANES-1:0] bank_s17 = tag_pipe[(DELAYED-1)*LANES+:LANES];
  wire valid_s17 = valid_pipe[DELAYED-1];

  tmo_cnv_bank #(
      .TERMS  (TERMS),
      .LANES  (LANES),
      .CSLOT_W(CSLOT_W)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .bfg_bank_s17    (bank_s17),
      .in_bank_lock    (in_bank_lock),
      .csr_cf_we       (csr_cf_we),
      .csr_cf_bank     (csr_cf_bank),
      .csr_cf_addr     (csr_cf_addr),
      .csr_cf_im       (csr_cf_im),
      .csr_cf_data     (csr_cf_data),
      .csr_cf_rd_req   (csr_cf_rd_req),
      .csr_cf_rd_bank  (csr_cf_rd_bank),
      .csr_cf_rd_addr  (csr_cf_rd_addr),
      .csr_cf_rd_im    (csr_cf_rd_im),
      .cnv_cf_rd_valid (),
      .cnv_cf_rd_data  (),
      .eng_cf_we       (eng_cf_we),
      .eng_cf_bank     (eng_cf_bank),
      .eng_cf_addr     (eng_cf_addr),
      .eng_cf_re       (eng_cf_re),
      .eng_cf_im       (eng_cf_im),
      .eng_cf_rd_req   (eng_cf_rd_req),
      .eng_cf_rd_bank  (eng_cf_rd_bank),
      .eng_cf_rd_addr  (eng_cf_rd_addr),
      .cnv_eng_rd_valid(),
      .cnv_eng_rd_data (),
      .cnv_coef_s18    (coef_s18)
  );

  // RESET IN THE FIRST CLOCK ONLY
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // TAGS FROM STAGE 1 TO STAGE 17
  // tmo_bfg delays the tags by a plain register chain. The chain starts
  // with any beats in it, so that a sample reaches stage 18 from the second
  // clock on rather than after 17 clocks of the bounded run.
  reg valid_s18 = 1'b0;
  reg [LANES-1:0] bank_s18;
  reg [1:0] named;
  integer stage;

  always @(posedge clk) begin
    tag_pipe   <= {tag_pipe[(DELAYED-1)*LANES-1:0], bank_s1};
    valid_pipe <= {valid_pipe[DELAYED-2:0], valid_s1};
    valid_s18  <= valid_s17;
    bank_s18   <= bank_s17;
  end

  always @* begin
    named = valid_s1 ? {|bank_s1, ~&bank_s1} : 2'b00;
    for (stage = 0; stage < DELAYED; stage = stage + 1) begin
      if (valid_pipe[stage]) begin
        named = named | {|tag_pipe[stage*LANES+:LANES], ~&tag_pipe[stage*LANES+:LANES]};
      end
    end
  end

  // The lock that tmo_in gives, as its own proof shows: an unlocked bank is
  // named by no beat in stages 1 to 17.
  always @* begin
    assume (rst_n == started);
    assume ((named & ~in_bank_lock) == 2'b00);
  end

  // BANK CONTENTS BY THE RULES
  // A write to a locked bank or to a term that is not built is dropped, and
  // the engine wins an entry that both ports write in one clock.
  localparam integer ENTRIES = 2 * TERMS;

  reg [ENTRIES*C_W-1:0] want_re = {(ENTRIES * C_W) {1'b0}};
  reg [ENTRIES*C_W-1:0] want_im = {(ENTRIES * C_W) {1'b0}};
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (rst_n && csr_cf_we && !in_bank_lock[csr_cf_bank] && csr_cf_addr < TERMS &&
          entry == csr_cf_bank * TERMS + csr_cf_addr) begin
        if (csr_cf_im) begin
          want_im[entry*C_W+:C_W] <= csr_cf_data;
        end else begin
          want_re[entry*C_W+:C_W] <= csr_cf_data;
        end
      end
      if (rst_n && eng_cf_we && !in_bank_lock[eng_cf_bank] && eng_cf_addr < TERMS &&
          entry == eng_cf_bank * TERMS + eng_cf_addr) begin
        want_re[entry*C_W+:C_W] <= eng_cf_re;
        want_im[entry*C_W+:C_W] <= eng_cf_im;
      end
    end
  end

  // PROPERTIES
  // A sample in stage 18 holds, in every term, the stored parts and sums of
  // the bank that its lane's tag names.
  reg [C_W-1:0] part_re;
  reg [C_W-1:0] part_im;
  reg [CSLOT_W-1:0] slot_want;
  reg [LANES*BANK_W-1:0] coef_want;
  integer lane;
  integer term;

  always @* begin
    coef_want = {(LANES * BANK_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (term = 0; term < TERMS; term = term + 1) begin
        part_re = want_re[(bank_s18[lane]*TERMS+term)*C_W+:C_W];
        part_im = want_im[(bank_s18[lane]*TERMS+term)*C_W+:C_W];
        slot_want = {
          {part_im[C_W-1], part_im} + {part_re[C_W-1], part_re},
          {part_im[C_W-1], part_im} - {part_re[C_W-1], part_re},
          part_re
        };
        coef_want[(lane*TERMS+term)*CSLOT_W+:CSLOT_W] = slot_want;
      end
    end
  end

  always @(posedge clk) begin
    if (started && valid_s18) begin
      assert (coef_s18 == coef_want);
    end
  end

endmodule
