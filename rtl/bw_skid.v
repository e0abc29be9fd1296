// Register slice with skid entry

module bw_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg             main_valid_reg;
  reg             main_valid_next;
  reg [WIDTH-1:0] main_data_reg;
  reg [WIDTH-1:0] main_data_next;
  reg             skid_valid_reg;
  reg             skid_valid_next;
  reg [WIDTH-1:0] skid_data_reg;
  reg [WIDTH-1:0] skid_data_next;

  // Hold both handshakes low in reset
  assign s_ready = rst_n && !skid_valid_reg;
  assign m_valid = rst_n && main_valid_reg;
  assign m_data  = main_data_reg;

  // Advance output and skid entries
  always @* begin
    main_valid_next = main_valid_reg;
    main_data_next  = main_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;

    if (skid_valid_reg) begin
      if (m_ready) begin
        main_valid_next = 1'b1;
        main_data_next  = skid_data_reg;
        skid_valid_next = 1'b0;
      end
    end else if (!main_valid_reg || m_ready) begin
      main_valid_next = s_valid;
      if (s_valid) begin
        main_data_next = s_data;
      end
    end else if (s_valid) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end
  end

  // Reset control, not data
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
    main_data_reg <= main_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
