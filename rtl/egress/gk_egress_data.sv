// Egress data FIFO in two beat banks
module gk_egress_data
  import gk_pkg::*;
  import gk_egress_pkg::*;
(
    input  logic                  clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  reserve_i,
    input  logic [           1:0] reserve_beats_i,
    output logic                  row_room_o,
    input  logic                  wr_valid_i,
    input  logic [           1:0] wr_beats_i,
    input  logic [ROW_DATA_W-1:0] wr_data_i,
    input  logic                  rd_en_i,
    output logic [    DATA_W-1:0] rd_data_o,
    output logic [DATA_CNT_W-1:0] count_o
);

  `include "gk_assert.svh"

  localparam int unsigned BANK_DEPTH = DATA_BEATS / 2;
  localparam int unsigned BANK_ADDR_W = DATA_PTR_W - 1;

  logic [DATA_PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [DATA_CNT_W-1:0]                  count_q;
  logic [DATA_CNT_W-1:0]                  reserved_q;
  logic                                   rd_bank_q;

  // Place beat 0 at the write pointer and beat 1 after it
  logic [DATA_PTR_W-1:0]                  second_ptr;
  logic [           1:0]                  bank_we;
  logic [           1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic [           1:0][     DATA_W-1:0] bank_wdata;
  logic [           1:0][     DATA_W-1:0] bank_rdata;
  logic [DATA_W-1:0] beat0, beat1;

  assign second_ptr = wr_ptr_q + 1'b1;
  assign beat0      = wr_data_i[DATA_W-1:0];
  assign beat1      = wr_data_i[ROW_DATA_W-1:DATA_W];

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    if (wr_valid_i) begin
      bank_we[wr_ptr_q[0]]    = 1'b1;
      bank_waddr[wr_ptr_q[0]] = wr_ptr_q[DATA_PTR_W-1:1];
      bank_wdata[wr_ptr_q[0]] = beat0;
      if (wr_beats_i == 2'd2) begin
        bank_we[second_ptr[0]]    = 1'b1;
        bank_waddr[second_ptr[0]] = second_ptr[DATA_PTR_W-1:1];
        bank_wdata[second_ptr[0]] = beat1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    gk_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i && (rd_ptr_q[0] == 1'(b))),
        .rd_addr_i(rd_ptr_q[DATA_PTR_W-1:1]),
        .rd_data_o(bank_rdata[b]),
        .wr_en_i  (bank_we[b]),
        .wr_addr_i(bank_waddr[b]),
        .wr_data_i(bank_wdata[b])
    );
  end

  // Track pointers, stored beats and reserved space
  logic [DATA_CNT_W-1:0] written;

  assign written = wr_valid_i ? DATA_CNT_W'(wr_beats_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      reserved_q <= '0;
      rd_bank_q  <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + DATA_PTR_W'(written);
      count_q <= count_q + written - DATA_CNT_W'(rd_en_i);
      reserved_q <= reserved_q + (reserve_i ? DATA_CNT_W'(reserve_beats_i) : '0) -
          DATA_CNT_W'(rd_en_i);
      if (rd_en_i) begin
        rd_ptr_q  <= rd_ptr_q + 1'b1;
        rd_bank_q <= rd_ptr_q[0];
      end
    end
  end

  assign row_room_o = (reserved_q <= DATA_CNT_W'(DATA_BEATS - BEATS_PER_ROW));
  assign rd_data_o  = bank_rdata[rd_bank_q];
  assign count_o    = count_q;

  `GK_ASSERT_NEVER(ReadWhenEmpty, rd_en_i && (count_q == '0))
  `GK_ASSERT(StoredWithinReserved, count_q <= reserved_q)
  `GK_ASSERT(ReservedWithinDepth, reserved_q <= DATA_CNT_W'(DATA_BEATS))
  `GK_ASSERT(WriteBeats, wr_valid_i |-> (wr_beats_i == 2'd1) || (wr_beats_i == 2'd2))

endmodule
