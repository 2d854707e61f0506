// Gakyid-TM port bundle
interface gk_tm_if (
  input logic clk
);
  import gk_pkg::*;

  logic rst_n;

  // Cycle numbers, cycle 0 being the first rising edge with rst_n high
  longint cycle;
  longint total_cycles;

  // Ingress stream
  logic [DATA_W-1:0] s_tdata;
  logic [KEEP_W-1:0] s_tkeep;
  logic s_tlast;
  logic [TUSER_IN_W-1:0] s_tuser;
  logic s_tvalid;
  logic s_tready;

  // Egress stream
  logic [DATA_W-1:0] m_tdata;
  logic [KEEP_W-1:0] m_tkeep;
  logic m_tlast;
  logic [TUSER_OUT_W-1:0] m_tuser;
  logic m_tvalid;
  logic m_tready;

  // MAC credits
  logic credit_valid;
  logic [CREDIT_UNITS_W-1:0] credit_units;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq;

  // Count cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) total_cycles <= total_cycles + 1;
  initial total_cycles = 0;

  // Check egress handshake
  property p_m_hold;
    @(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(m_tdata) && $stable(m_tkeep)
                                && $stable(m_tlast) && $stable(m_tuser);
  endproperty
  a_m_hold : assert property (p_m_hold)
  else $error("[%0t] m_axis payload changed or valid dropped before ready", $time);

  a_m_known : assert property (@(posedge clk) disable iff (!rst_n)
                               !$isunknown({m_tvalid, s_tready, pready, irq}))
  else $error("[%0t] X on a control output", $time);

  a_m_payload_known : assert property (@(posedge clk) disable iff (!rst_n)
                                       m_tvalid |-> !$isunknown({m_tkeep, m_tlast}))
  else $error("[%0t] X on m_axis tkeep or tlast while valid", $time);

  a_apb_known : assert property (@(posedge clk) disable iff (!rst_n)
                                 psel && penable && pready |-> !$isunknown(pslverr))
  else $error("[%0t] X on pslverr", $time);

  // Check that nothing is offered or accepted in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0 && (s_tready !== 1'b0 || m_tvalid !== 1'b0))
      $error("[%0t] s_tready or m_tvalid not low in reset", $time);
  end

endinterface
