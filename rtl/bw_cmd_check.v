// Descriptor checks
`include "bw_defs.vh"

// The checks read only some bits of each field and of the first descriptor
/* verilator lint_off UNUSEDSIGNAL */
module bw_cmd_check (
    input  wire [ `BW_DESC_W-1:0] desc,
    input  wire                   second,
    input  wire                   next_posted,
    input  wire [ `BW_DESC_W-1:0] first_desc,
    output reg  [`BW_FAULT_W-1:0] code
);

  localparam [10:0] FLEN_MAX = 11'd1024;

  // Descriptor fields
  wire [2:0] agg = desc[`BW_D_AGG];
  wire fmt = desc[`BW_D_FMT];
  wire mlp_next = desc[`BW_D_MLP_NEXT];
  wire sampled = desc[`BW_D_SAMPLED];
  wire [1:0] readout = desc[`BW_D_READOUT];
  wire chained = desc[`BW_D_CHAINED];
  wire [7:0] samples = desc[`BW_D_SAMPLES];
  wire [23:0] nv = desc[`BW_D_NV];
  wire [5:0] agg_shift = desc[`BW_D_AGG_SHIFT];
  wire [10:0] flen_in = desc[`BW_D_FLEN_IN];
  wire [10:0] flen_out = desc[`BW_D_FLEN_OUT];
  wire [10:0] hidden = desc[`BW_D_HIDDEN];
  wire [23:0] ro_first = desc[`BW_D_RO_FIRST];
  wire [23:0] ro_last = desc[`BW_D_RO_LAST];
  wire [31:0] colptr = desc[`BW_D_COLPTR];
  wire [31:0] rowidx = desc[`BW_D_ROWIDX];
  wire [31:0] coef = desc[`BW_D_COEF];
  wire [31:0] selfcoef = desc[`BW_D_SELFCOEF];
  wire [31:0] x_in = desc[`BW_D_X_IN];
  wire [31:0] weights = desc[`BW_D_W];
  wire [31:0] bias = desc[`BW_D_BIAS];
  wire [31:0] x_out = desc[`BW_D_X_OUT];
  wire [31:0] ro_ptr = desc[`BW_D_RO_PTR];

  // Reserved bits
  wire rsv_bad = desc[3] ||
                   (|desc[`BW_D_W0_RSV_LO]) ||
                   (|desc[`BW_D_W0_RSV_HI]) ||
                   (|desc[`BW_D_W1_RSV]) ||
                   (|desc[`BW_D_W2_RSV]) ||
                   (|desc[`BW_D_W3_RSV]) ||
                   (|desc[`BW_D_W5_RSV]) ||
                   (|desc[`BW_D_W6_RSV]);

  // Codes and flags
  wire code_bad = (agg > `BW_AGG_MIN) ||
                    (sampled && (agg == `BW_AGG_SUM_COEF)) ||
                    (!second && chained);

  // Pointer alignment
  wire align_bad = (|x_in[6:0]) || (|x_out[6:0]) || (|weights[6:0]) || (|bias[6:0]) ||
                     (|colptr[1:0]) || (|rowidx[1:0]) || (|coef[1:0]) || (|ro_ptr[1:0]) ||
                     selfcoef[0];

  // Lengths and ranges
  wire flen_in_bad = (flen_in == 11'd0) || (flen_in > FLEN_MAX);
  wire flen_out_bad = (flen_out == 11'd0) || (flen_out > FLEN_MAX);
  wire samples_bad = sampled ? ((samples == 8'd0) || (samples > 8'd64)) : (samples != 8'd0);
  wire hidden_bad = mlp_next ? ((hidden == 11'd0) || (hidden > FLEN_MAX)) : (hidden != 11'd0);
  wire readout_bad = (readout != `BW_RO_NONE) && ((ro_first > ro_last) || (ro_last >= nv));
  wire range_bad    = (nv == 24'd0) || flen_in_bad || flen_out_bad || samples_bad ||
                        hidden_bad || readout_bad || (agg_shift > 6'd47);

  // Chained pair
  wire chain_first_bad  = !second && mlp_next &&
                            (!next_posted || (readout != `BW_RO_NONE) || (flen_out != hidden));
  wire chain_second_bad = second &&
                            (!chained || mlp_next || (readout != `BW_RO_NONE) ||
                             (nv != first_desc[`BW_D_NV]) ||
                             (fmt != first_desc[`BW_D_FMT]) ||
                             (flen_in != first_desc[`BW_D_HIDDEN]));

  // Pick the first failing check in table order
  always @* begin
    if (rsv_bad) begin
      code = `BW_FAULT_DESC_RSV;
    end else if (code_bad) begin
      code = `BW_FAULT_DESC_CODE;
    end else if (align_bad) begin
      code = `BW_FAULT_DESC_ALIGN;
    end else if (range_bad) begin
      code = `BW_FAULT_DESC_RANGE;
    end else if (chain_first_bad || chain_second_bad) begin
      code = `BW_FAULT_DESC_CHAIN;
    end else begin
      code = `BW_FAULT_NONE;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
