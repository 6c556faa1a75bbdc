// Two coefficient banks with stored sums, write and read ports, and the lane coefficient registers.
module tmo_cnv_bank #(
    parameter integer TERMS   = 47,
    parameter integer LANES   = 2,
    parameter integer CSLOT_W = 56   // {c+d, d-c, c}
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [              LANES-1:0] bfg_bank_s17,
    input  wire [                    1:0] in_bank_lock,
    // host write and read
    input  wire                           csr_cf_we,
    input  wire                           csr_cf_bank,
    input  wire [                    5:0] csr_cf_addr,
    input  wire                           csr_cf_im,
    input  wire [                   17:0] csr_cf_data,
    input  wire                           csr_cf_rd_req,
    input  wire                           csr_cf_rd_bank,
    input  wire [                    5:0] csr_cf_rd_addr,
    input  wire                           csr_cf_rd_im,
    output wire                           cnv_cf_rd_valid,
    output wire [                   17:0] cnv_cf_rd_data,
    // engine write and read
    input  wire                           eng_cf_we,
    input  wire                           eng_cf_bank,
    input  wire [                    5:0] eng_cf_addr,
    input  wire [                   17:0] eng_cf_re,
    input  wire [                   17:0] eng_cf_im,
    input  wire                           eng_cf_rd_req,
    input  wire                           eng_cf_rd_bank,
    input  wire [                    5:0] eng_cf_rd_addr,
    output wire                           cnv_eng_rd_valid,
    output wire [                   35:0] cnv_eng_rd_data,
    // lane coefficient registers
    output wire [LANES*TERMS*CSLOT_W-1:0] cnv_coef_s18
);

  `include "tmo_defs.vh"

  localparam integer C_W = TMO_COEF_W;
  localparam integer G_W = TMO_GSUM_W;
  localparam integer BANKS = 2;
  localparam integer ENTRIES = BANKS * TERMS;  // entry = bank * TERMS + term
  localparam integer BANK_W = TERMS * CSLOT_W;

  // WRITE DECODE
  // A write to a locked bank, or to a term that is not built, enables no
  // entry and is lost. When both ports hit one entry in a clock the engine
  // value is kept. The address is decoded in two halves of three bits and
  // the bank select joins the upper half, so that no port bit drives more
  // than a few gates of the 94 enables.
  localparam integer GROUP_W = 3;
  localparam integer GROUPS = 1 << GROUP_W;

  wire [BANKS-1:0] host_bank_sel = {csr_cf_bank, ~csr_cf_bank} & ~in_bank_lock & {BANKS{csr_cf_we}};
  wire [BANKS-1:0] eng_bank_sel = {eng_cf_bank, ~eng_cf_bank} & ~in_bank_lock & {BANKS{eng_cf_we}};
  wire [GROUPS-1:0] host_high = {{(GROUPS - 1) {1'b0}}, 1'b1} << csr_cf_addr[2*GROUP_W-1:GROUP_W];
  wire [GROUPS-1:0] host_low = {{(GROUPS - 1) {1'b0}}, 1'b1} << csr_cf_addr[GROUP_W-1:0];
  wire [GROUPS-1:0] eng_high = {{(GROUPS - 1) {1'b0}}, 1'b1} << eng_cf_addr[2*GROUP_W-1:GROUP_W];
  wire [GROUPS-1:0] eng_low = {{(GROUPS - 1) {1'b0}}, 1'b1} << eng_cf_addr[GROUP_W-1:0];
  wire [ENTRIES-1:0] eng_hit;
  wire [ENTRIES-1:0] re_we;
  wire [ENTRIES-1:0] im_we;

  genvar bank;
  genvar term;
  genvar lane;
  genvar index;
  genvar group;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank_we
      wire [GROUPS-1:0] host_re_group;
      wire [GROUPS-1:0] host_im_group;
      wire [GROUPS-1:0] eng_group;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        assign host_re_group[group] = host_bank_sel[bank] & host_high[group] & ~csr_cf_im;
        assign host_im_group[group] = host_bank_sel[bank] & host_high[group] & csr_cf_im;
        assign eng_group[group]     = eng_bank_sel[bank] & eng_high[group];
      end

      for (term = 0; term < TERMS; term = term + 1) begin : g_term_we
        localparam integer ENTRY = bank * TERMS + term;
        localparam integer HIGH = term / GROUPS;
        localparam integer LOW = term % GROUPS;
        assign eng_hit[ENTRY] = eng_group[HIGH] & eng_low[LOW];
        assign re_we[ENTRY]   = eng_hit[ENTRY] | (host_re_group[HIGH] & host_low[LOW]);
        assign im_we[ENTRY]   = eng_hit[ENTRY] | (host_im_group[HIGH] & host_low[LOW]);
      end
    end
  endgenerate

  // STORED PARTS
  reg [ENTRIES*C_W-1:0] bank_re_q;  // c
  reg [ENTRIES*C_W-1:0] bank_im_q;  // d

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_re_q <= {ENTRIES * C_W{1'b0}};
      bank_im_q <= {ENTRIES * C_W{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (re_we[entry]) begin
          bank_re_q[entry*C_W+:C_W] <= eng_hit[entry] ? eng_cf_re : csr_cf_data;
        end
        if (im_we[entry]) begin
          bank_im_q[entry*C_W+:C_W] <= eng_hit[entry] ? eng_cf_im : csr_cf_data;
        end
      end
    end
  end

  // STORED SUMS
  // Each entry has its own two adders and follows its parts one edge later.
  // A shared adder would need the other part through a 94-way mux and could
  // not serve host and engine writes in one clock.
  reg  [    ENTRIES-1:0] sum_pend_q;
  reg  [ENTRIES*G_W-1:0] bank_sum_q;  // c + d
  reg  [ENTRIES*G_W-1:0] bank_diff_q;  // d - c

  wire [ENTRIES*G_W-1:0] sum_next;
  wire [ENTRIES*G_W-1:0] diff_next;

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_sum
      wire [C_W-1:0] part_re = bank_re_q[index*C_W+:C_W];
      wire [C_W-1:0] part_im = bank_im_q[index*C_W+:C_W];
      assign sum_next[index*G_W+:G_W]  = {part_im[C_W-1], part_im} + {part_re[C_W-1], part_re};
      assign diff_next[index*G_W+:G_W] = {part_im[C_W-1], part_im} - {part_re[C_W-1], part_re};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_pend_q  <= {ENTRIES{1'b0}};
      bank_sum_q  <= {ENTRIES * G_W{1'b0}};
      bank_diff_q <= {ENTRIES * G_W{1'b0}};
    end else begin
      sum_pend_q <= re_we | im_we;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (sum_pend_q[entry]) begin
          bank_sum_q[entry*G_W+:G_W]  <= sum_next[entry*G_W+:G_W];
          bank_diff_q[entry*G_W+:G_W] <= diff_next[entry*G_W+:G_W];
        end
      end
    end
  end

  // COEFFICIENT SLOTS
  wire [BANKS*BANK_W-1:0] bank_slot;

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_slot
      assign bank_slot[index*CSLOT_W+:CSLOT_W] = {
        bank_sum_q[index*G_W+:G_W], bank_diff_q[index*G_W+:G_W], bank_re_q[index*C_W+:C_W]
      };
    end
  endgenerate

  // LANE COEFFICIENT REGISTERS
  // Loaded at the edge that ends stage 17 from the bank that the lane's tag
  // names, so the stage-19 multiplies of a sample read one bank for every
  // term.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [BANK_W-1:0] coef_s18;

      always @(posedge clk) begin
        coef_s18 <= bfg_bank_s17[lane] ? bank_slot[BANK_W+:BANK_W] : bank_slot[0+:BANK_W];
      end

      assign cnv_coef_s18[lane*BANK_W+:BANK_W] = coef_s18;
    end
  endgenerate

  // READ PORTS
  wire [ENTRIES*C_W-1:0] host_rd_entry;

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_host_rd
      assign host_rd_entry[index*C_W+:C_W] =
          csr_cf_rd_im ? bank_im_q[index*C_W+:C_W] : bank_re_q[index*C_W+:C_W];
    end
  endgenerate

  wire [ENTRIES*2*C_W-1:0] eng_rd_entry;

  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_eng_rd
      assign eng_rd_entry[index*2*C_W+:2*C_W] = {
        bank_im_q[index*C_W+:C_W], bank_re_q[index*C_W+:C_W]
      };
    end
  endgenerate

  tmo_cnv_rd #(
      .TERMS (TERMS),
      .DATA_W(C_W)
  ) u_host_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .cnv_rd_req  (csr_cf_rd_req),
      .cnv_rd_bank (csr_cf_rd_bank),
      .cnv_rd_addr (csr_cf_rd_addr),
      .cnv_rd_entry(host_rd_entry),
      .cnv_rd_valid(cnv_cf_rd_valid),
      .cnv_rd_data (cnv_cf_rd_data)
  );

  tmo_cnv_rd #(
      .TERMS (TERMS),
      .DATA_W(2 * C_W)
  ) u_eng_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .cnv_rd_req  (eng_cf_rd_req),
      .cnv_rd_bank (eng_cf_rd_bank),
      .cnv_rd_addr (eng_cf_rd_addr),
      .cnv_rd_entry(eng_rd_entry),
      .cnv_rd_valid(cnv_eng_rd_valid),
      .cnv_rd_data (cnv_eng_rd_data)
  );

endmodule
