// ============================================================================
// mtk_ds_search_checker.sv : assertions of the code search
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_search_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_valid,
    input wire [   `MTK_DS_TAG_W-1:0] s_tag,
    input wire                        m_valid,
    input wire [   `MTK_DS_TAG_W-1:0] m_tag,
    input wire                        m_det,
    input wire [ `MTK_DS_PHASE_W-1:0] m_det_phase,
    input wire [   `MTK_DS_BIN_W-1:0] m_det_bin,
    input wire [   `MTK_DS_SUM_W-1:0] m_det_sum,
    input wire [ `MTK_DS_LOOKS_W-1:0] m_det_looks,
    input wire [ `MTK_DS_FLOOR_W-1:0] m_det_floor
);

  localparam BIN_MAX = `MTK_DS_BIN_MAX;
  localparam SEARCH_LAT_MAX = `MTK_DS_SEARCH_LAT_MAX;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // One output per beat at one latency, at most the specification's
  // ==========================================================================
  // The latency is the sum of three unit localparams, so it is measured on
  // the first beat and held to on every later one.
  longint                   cycle;
  longint                   issue_cycle[$];
  reg     [`MTK_DS_TAG_W-1:0] issue_tag[$];
  longint                   latency = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      issue_cycle.delete();
      issue_tag.delete();
    end else begin
      cycle <= cycle + 1;
      if (s_valid) begin
        issue_cycle.push_back(cycle);
        issue_tag.push_back(s_tag);
      end
      if (m_valid) begin
        if (issue_cycle.size() == 0) begin
          $error("mtk_ds_search: output without a beat at %0t", $time);
        end else begin
          if (latency < 0) latency = cycle - issue_cycle[0];
          if (cycle - issue_cycle[0] != latency) begin
            $error("mtk_ds_search: latency %0d, first beat %0d, at %0t", cycle - issue_cycle[0], latency, $time);
          end
          if (m_tag != issue_tag[0]) $error("mtk_ds_search: tag not handed on at %0t", $time);
          void'(issue_cycle.pop_front());
          void'(issue_tag.pop_front());
        end
      end
      if (issue_cycle.size() > 0 && cycle - issue_cycle[0] > SEARCH_LAT_MAX) begin
        $error("mtk_ds_search: no output %0d cycles after a beat at %0t", SEARCH_LAT_MAX, $time);
      end
    end
  end

  a_slot_spacing :
  assert property (s_valid |=> !s_valid [* 15])
  else $error("mtk_ds_search: s_valid closer than 16 cycles at %0t", $time);

  a_det_bin_range :
  assert property (m_valid && m_det |-> ($signed(m_det_bin) >= -BIN_MAX) && ($signed(m_det_bin) <= BIN_MAX))
  else $error("mtk_ds_search: handoff bin out of range at %0t", $time);

  a_det_looks :
  assert property (m_valid && m_det |-> (m_det_looks >= `MTK_DS_HANDOFF_LOOKS) && (m_det_looks <= `MTK_DS_LOOKS))
  else $error("mtk_ds_search: handoff with %0d looks at %0t", m_det_looks, $time);

  a_handoff_zero :
  assert property (m_valid && !m_det |-> {m_det_phase, m_det_bin, m_det_sum, m_det_looks, m_det_floor} == '0)
  else $error("mtk_ds_search: handoff fields not zero at %0t", $time);

endmodule

bind mtk_ds_search mtk_ds_search_checker u_ds_search_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_tag      (s_tag),
    .m_valid    (m_valid),
    .m_tag      (m_tag),
    .m_det      (m_det),
    .m_det_phase(m_det_phase),
    .m_det_bin  (m_det_bin),
    .m_det_sum  (m_det_sum),
    .m_det_looks(m_det_looks),
    .m_det_floor(m_det_floor)
);
