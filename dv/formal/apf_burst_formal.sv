// Formal harness of the two burst FIFO kinds at small depth.
module apf_burst_formal
  import apf_pkg::*;
  import apf_formal_pkg::*;
#(
    localparam int unsigned OrderW = 2 * (RegionLines - 1),
    localparam int unsigned LimitW = $clog2(4 * MaxDegree + 1)
) (
    input logic                       clk_i,
    input logic                       enable_i,
    input logic                       flush_i,
    input logic                       tick_i,
    input logic   [         AgeW-1:0] age_limit_i,
    input logic   [              1:0] push_i,
    input burst_t [              1:0] burst_i,
    input logic                       cand_ready_i,
    input logic                       spatial_push_i,
    input logic   [        LineW-1:0] spatial_trigger_i,
    input logic   [       OrderW-1:0] spatial_order_i,
    input logic   [       LimitW-1:0] spatial_limit_i,
    input logic                       spatial_region_2m_i,
    input fill_e                      spatial_fill_i,
    input logic                       spatial_ready_i,
    input logic   [          PaW-1:0] region_addr_i,
    input logic   [RegionOffsetW-1:0] region_offset_i,
    input logic   [          PaW-1:0] region_trigger_i,
    input logic                       region_2m_i
);

  // RESET
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // A burst holds one to MaxDegree candidates, the first in its region, a footprint at least one
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (push_i[k]) assume (burst_i[k].count >= DegW'(1) && burst_i[k].count <= DegW'(MaxDegree));
      if (push_i[k])
        assume (same_region(
            line_of(burst_i[k].addr), burst_i[k].trigger_line, burst_i[k].region_2m
        ));
    end
    if (spatial_push_i) assume (spatial_order_i != '0 && spatial_limit_i != '0);
  end

  // The stride engine's offset forms of the region test against the full add, the second for a
  // burst that starts from another lane's address near its trigger
  logic [PaW-1:0] region_sum;
  logic [PaW-1:0] region_gap;
  logic [RegionOffsetW-1:0] regions;

  assign region_sum = region_addr_i + PaW'($signed(region_offset_i));
  assign region_gap = region_trigger_i - region_addr_i;
  assign regions = regions_between(region_addr_i, region_trigger_i, region_2m_i);

  always_comb begin
    assume ((region_gap[PaW-1:28] == '0) || (region_gap[PaW-1:28] == '1));
    f_lands_in_region :
    assert (lands_in_region(
        region_addr_i, region_offset_i, region_2m_i
    ) == same_region(
        line_of(region_sum), line_of(region_addr_i), region_2m_i
    ));
    f_lands_regions_on :
    assert (lands_regions_on(
        region_addr_i, region_offset_i, regions, regions - 1'b1, region_2m_i
    ) == same_region(
        line_of(region_sum), line_of(region_trigger_i), region_2m_i
    ));
  end

  apf_burst #(
      .Depth    (FormalCfg.BurstDepth),
      .NumWrites(2)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (enable_i),
      .flush_i     (flush_i),
      .tick_i      (tick_i),
      .age_limit_i (age_limit_i),
      .push_i      (push_i),
      .burst_i     (burst_i),
      .cand_valid_o(),
      .cand_o      (),
      .cand_ready_i(cand_ready_i),
      .drop_o      (),
      .age_out_o   ()
  );

  apf_spatial_burst #(
      .Depth(FormalCfg.BurstDepth)
  ) u_spatial_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable_i),
      .flush_i       (flush_i),
      .tick_i        (tick_i),
      .age_limit_i   (age_limit_i),
      .push_i        (spatial_push_i),
      .trigger_line_i(spatial_trigger_i),
      .order_i       (spatial_order_i),
      .limit_i       (spatial_limit_i),
      .region_2m_i   (spatial_region_2m_i),
      .fill_i        (spatial_fill_i),
      .cand_valid_o  (),
      .cand_o        (),
      .cand_ready_i  (spatial_ready_i),
      .drop_o        (),
      .age_out_o     ()
  );

endmodule
