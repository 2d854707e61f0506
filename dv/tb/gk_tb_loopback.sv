// Loopback stand-in for gk_tm
module gk_tb_loopback
  import gk_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [DATA_W-1:0]         s_axis_tdata_i,
  input  logic [KEEP_W-1:0]         s_axis_tkeep_i,
  input  logic                      s_axis_tlast_i,
  input  logic [TUSER_IN_W-1:0]     s_axis_tuser_i,
  input  logic                      s_axis_tvalid_i,
  output logic                      s_axis_tready_o,
  output logic [DATA_W-1:0]         m_axis_tdata_o,
  output logic [KEEP_W-1:0]         m_axis_tkeep_o,
  output logic                      m_axis_tlast_o,
  output logic [TUSER_OUT_W-1:0]    m_axis_tuser_o,
  output logic                      m_axis_tvalid_o,
  input  logic                      m_axis_tready_i,
  input  logic                      credit_valid_i,
  input  logic [CREDIT_UNITS_W-1:0] credit_units_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [3:0]                pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,
  output logic                      irq_o
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned MEM_WORDS = 256;
  localparam logic [APB_ADDR_W-1:0] MEM_LIMIT = APB_ADDR_W'(MEM_WORDS * 4);

  typedef struct packed {
    logic [DATA_W-1:0]      data;
    logic [KEEP_W-1:0]      keep;
    logic                   last;
    logic [TUSER_OUT_W-1:0] user;
  } beat_t;

  beat_t fifo_q[DEPTH];
  logic [PTR_W:0] wr_ptr_q, rd_ptr_q;
  logic [PTR_W:0] count;
  logic in_first_q, out_first_q;
  logic [TUSER_OUT_W-1:0] in_user_q, in_user;
  logic [CREDIT_CNT_W-1:0] credits_q;
  logic s_ready_q;
  logic push, pop, start;
  gk_tuser_in_t tu_in;
  gk_tuser_out_t tu_out, head_user;
  beat_t head;

  // Ingress side
  assign count = wr_ptr_q - rd_ptr_q;
  assign s_axis_tready_o = s_ready_q;
  assign push = s_axis_tvalid_i && s_axis_tready_o;
  assign tu_in = s_axis_tuser_i;

  always_comb begin
    tu_out = '0;
    tu_out.flow = tu_in.flow;
    tu_out.slice = tu_in.slice;
    tu_out.cls = tu_in.cls;
    tu_out.length = tu_in.length;
    in_user = in_first_q ? TUSER_OUT_W'(tu_out) : in_user_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      in_first_q <= 1'b1;
      in_user_q <= '0;
      s_ready_q <= 1'b0;
    end else begin
      s_ready_q <= count < PTR_W'(DEPTH - 3);
      if (push) begin
        fifo_q[wr_ptr_q[PTR_W-1:0]] <= '{
            data: s_axis_tdata_i,
            keep: s_axis_tkeep_i,
            last: s_axis_tlast_i,
            user: in_user
        };
        wr_ptr_q <= wr_ptr_q + 1'b1;
        in_first_q <= s_axis_tlast_i;
        in_user_q <= in_user;
      end
    end
  end

  // Egress side, a packet starts once the credits cover its beats
  assign head = fifo_q[rd_ptr_q[PTR_W-1:0]];
  assign head_user = head.user;
  assign m_axis_tdata_o = head.data;
  assign m_axis_tkeep_o = head.keep;
  assign m_axis_tlast_o = head.last;
  assign m_axis_tuser_o = out_first_q ? head.user : '0;
  // Hold back one packet start in eight when asked, to prove the egress meter
  logic stall_q;
  bit stall_enable;
  string test_name;
  initial stall_enable = $value$plusargs("TEST=%s", test_name) && test_name == "loop_meter_stall";

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_q <= 1'b0;
    else stall_q <= stall_enable && ($urandom_range(7) == 0);
  end

  assign m_axis_tvalid_o = rst_ni && count != 0 && !(out_first_q && stall_q) &&
      (!out_first_q || credits_q >= CREDIT_CNT_W'(beats_for_len(head_user.length)));
  assign pop = m_axis_tvalid_o && m_axis_tready_i;
  assign start = pop && out_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      out_first_q <= 1'b1;
      credits_q <= '0;
    end else begin
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        out_first_q <= head.last;
      end
      credits_q <= credits_q + (credit_valid_i ? CREDIT_CNT_W'(credit_units_i) : '0)
                   - (start ? CREDIT_CNT_W'(beats_for_len(head_user.length)) : '0);
    end
  end

  // APB memory with random wait states, error above the memory
  logic [APB_DATA_W-1:0] mem_q[MEM_WORDS];
  logic [1:0] wait_q;
  logic access;

  assign access = psel_i && penable_i;
  assign pready_o = access && wait_q == 0;
  assign pslverr_o = pready_o && paddr_i >= MEM_LIMIT;
  assign prdata_o = pready_o && !pwrite_i && paddr_i < MEM_LIMIT ? mem_q[paddr_i[9:2]] : '0;
  assign irq_o = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (psel_i && !penable_i) begin
      wait_q <= 2'($urandom_range(2));
    end else if (access && wait_q != 0) begin
      wait_q <= wait_q - 1'b1;
    end else if (pready_o && pwrite_i && paddr_i < MEM_LIMIT) begin
      for (int i = 0; i < 4; i++) if (pstrb_i[i]) mem_q[paddr_i[9:2]][8*i+:8] <= pwdata_i[8*i+:8];
    end
  end

endmodule
