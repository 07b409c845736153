// Testbench with two instances behind one front end

module anf_tb_pair
  import anf_pkg::*;
(
    input  logic                  clk,
    input  logic                  tb_rst_n,
    input  logic                  rst_n_even,
    input  logic                  s_apb_psel_even,
    input  logic                  s_apb_penable_even,
    input  logic                  s_apb_pwrite_even,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_even,
    input  logic [          31:0] s_apb_pwdata_even,
    input  logic [           3:0] s_apb_pstrb_even,
    input  logic [           2:0] s_apb_pprot_even,
    output logic [          31:0] s_apb_prdata_even,
    output logic                  s_apb_pready_even,
    output logic                  s_apb_pslverr_even,
    output logic                  irq_even,
    input  logic                  rst_n_odd,
    input  logic                  s_apb_psel_odd,
    input  logic                  s_apb_penable_odd,
    input  logic                  s_apb_pwrite_odd,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr_odd,
    input  logic [          31:0] s_apb_pwdata_odd,
    input  logic [           3:0] s_apb_pstrb_odd,
    input  logic [           2:0] s_apb_pprot_odd,
    output logic [          31:0] s_apb_prdata_odd,
    output logic                  s_apb_pready_odd,
    output logic                  s_apb_pslverr_odd,
    output logic                  irq_odd
);

  // Even logical pages
  anf_tb u_even (
      .clk(clk),
      .rst_n(rst_n_even),
      .tb_rst_n(tb_rst_n),
      .s_apb_psel(s_apb_psel_even),
      .s_apb_penable(s_apb_penable_even),
      .s_apb_pwrite(s_apb_pwrite_even),
      .s_apb_paddr(s_apb_paddr_even),
      .s_apb_pwdata(s_apb_pwdata_even),
      .s_apb_pstrb(s_apb_pstrb_even),
      .s_apb_pprot(s_apb_pprot_even),
      .s_apb_prdata(s_apb_prdata_even),
      .s_apb_pready(s_apb_pready_even),
      .s_apb_pslverr(s_apb_pslverr_even),
      .irq(irq_even)
  );

  // Odd logical pages
  anf_tb u_odd (
      .clk(clk),
      .rst_n(rst_n_odd),
      .tb_rst_n(tb_rst_n),
      .s_apb_psel(s_apb_psel_odd),
      .s_apb_penable(s_apb_penable_odd),
      .s_apb_pwrite(s_apb_pwrite_odd),
      .s_apb_paddr(s_apb_paddr_odd),
      .s_apb_pwdata(s_apb_pwdata_odd),
      .s_apb_pstrb(s_apb_pstrb_odd),
      .s_apb_pprot(s_apb_pprot_odd),
      .s_apb_prdata(s_apb_prdata_odd),
      .s_apb_pready(s_apb_pready_odd),
      .s_apb_pslverr(s_apb_pslverr_odd),
      .irq(irq_odd)
  );

endmodule
