`include "csh_assert.svh"

module csh_acq_detect
  import csh_pkg::*;
  import csh_acq_pkg::*;
  import csh_acq_ctrl_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           valid_i,
    input  logic [        ACQ_MAG_W-1:0]                   peak_mag_i,
    input  logic [ ACQ_CELLS_COPIES-1:0][ ACQ_CELLS_W-1:0] cell_count_i,
    input  logic [        ACQ_SUM_W-1:0]                   cell_sum_i,
    input  logic [ACQ_THRESH_COPIES-1:0][ACQ_THRESH_W-1:0] threshold_i,
    output logic                                           valid_o,
    output logic                                           detected_o
);

  localparam int unsigned PeakW = ACQ_MAG_W + ACQ_CELLS_W;
  localparam int unsigned SumW = ACQ_THRESH_W + ACQ_SUM_W;
  localparam int unsigned CmpW = 64;

  // peak * count and threshold * sum, side by side
  logic             peak_valid;
  logic             sum_valid;
  logic [PeakW-1:0] peak_prod;
  logic [ SumW-1:0] sum_prod;

  csh_acq_mul #(
      .AW        (ACQ_CELLS_W),
      .BW        (ACQ_MAG_W),
      .ACopies   (ACQ_CELLS_COPIES),
      .SplitParts(1'b1)
  ) u_peak_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (cell_count_i),
      .b_i    (peak_mag_i),
      .valid_o(peak_valid),
      .prod_o (peak_prod)
  );

  csh_acq_mul #(
      .AW        (ACQ_THRESH_W),
      .BW        (ACQ_SUM_W),
      .ACopies   (ACQ_THRESH_COPIES),
      .SplitParts(1'b1)
  ) u_sum_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (threshold_i),
      .b_i    (cell_sum_i),
      .valid_o(sum_valid),
      .prod_o (sum_prod)
  );

  // a search that reported no cells never detects, whatever the threshold
  logic [ACQ_CELLS_W-1:0] cell_count_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_count_held <= '0;
    end else if (valid_i) begin
      cell_count_held <= cell_count_i[0];
    end
  end

  // the threshold has four fractional bits, so the peak side is scaled by 16
  logic [CmpW-1:0] left;
  logic [CmpW-1:0] right;

  assign left  = CmpW'({peak_prod, ACQ_THRESH_FRAC'(0)});
  assign right = CmpW'(sum_prod);

  // one compare, in the stage that the split byte products leave free
  logic detected_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q <= 1'b0;
      valid_q    <= 1'b0;
    end else begin
      valid_q <= peak_valid;
      if (peak_valid) begin
        detected_q <= left >= right && cell_count_held != '0;
      end
    end
  end

  assign valid_o    = valid_q;
  assign detected_o = detected_q;

  `CSH_ASSERT_STATIC(ProductsFit, PeakW + ACQ_THRESH_FRAC <= CmpW && SumW <= CmpW)
  `CSH_ASSERT(ProductsTogether, peak_valid == sum_valid, clk_i, rst_ni)
  `CSH_ASSERT_KNOWN(DetectValidKnown, valid_o, clk_i, rst_ni)

endmodule
