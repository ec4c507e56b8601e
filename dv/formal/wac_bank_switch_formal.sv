// Configuration unit with the enable and bank register of the ingest.
`include "wac_formal.svh"

module wac_bank_switch_formal
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic      [ApbAddrW-1:0] paddr_i,
    input logic      [        31:0] pwdata_i,
    input logic      [         3:0] pstrb_i,
    input fitc_req_t                fitc_req_i,

    // events in flight and the framer's open decision
    input logic [NumBanksCfg-1:0] bank_busy_i,
    input logic [            3:0] in_flight_i,
    input logic                   alloc_i
);

  `WAC_FORMAL_RESET

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  logic                                                      enable;
  logic                                                      active_bank;
  params_t  [NumBanksCfg-1:0]                                params;
  geom_t    [NumBanksCfg-1:0][NumLayers-1:0][NumModules-1:0] geom;
  const_t   [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rphi_const;
  const_t   [NumBanksCfg-1:0][ NumPairs-1:0][   NumGrid-1:0] seed_const;
  const_t   [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rz_const;
  fit_aux_t [NumBanksCfg-1:0]                                fit_aux;
  phi_t     [NumBanksCfg-1:0][ NbrWords-1:0]                 nbr_origin;
  logic     [    FitRamW-1:0]                                fitc_data;
  logic     [           31:0]                                prdata;
  logic                                                      pready;
  logic                                                      pslverr;

  wac_config u_config (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      ('0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .enable_o     (enable),
      .active_bank_o(active_bank),
      .armed_i      (1'b1),
      .bank_busy_i  (bank_busy_i),
      .in_flight_i  (in_flight_i),
      .params_o     (params),
      .geom_o       (geom),
      .rphi_o       (rphi_const),
      .seedc_o      (seed_const),
      .rz_o         (rz_const),
      .aux_o        (fit_aux),
      .nbr_o        (nbr_origin),
      .fitc_req_i   (fitc_req_i),
      .fitc_data_o  (fitc_data),
      .cnt_inc_i    ('0)
  );

  // ==========================================================================
  // INGEST INPUT REGISTER
  // ==========================================================================
  // Only the enable and bank lines. The framer opens an event from these
  // registers, one cycle after its first word.
  logic in_enable_q;
  logic in_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_enable_q <= 1'b0;
      in_bank_q   <= 1'b0;
    end else begin
      in_enable_q <= enable;
      in_bank_q   <= active_bank;
    end
  end

  `WAC_REQUIRE(AllocEnabled, alloc_i -> in_enable_q)

  // ==========================================================================
  // CHECKER
  // ==========================================================================
  wac_bank_switch_props #(
      .TablesW($bits(
          params[0]
      ) + $bits(
          geom[0]
      ) + $bits(
          rphi_const[0]
      ) + $bits(
          seed_const[0]
      ) + $bits(
          rz_const[0]
      ) + $bits(
          fit_aux[0]
      ) + $bits(
          nbr_origin[0]
      ))
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .write_access(u_config.write_access),
      .sel_tbl_data(u_config.sel_tbl_data),
      .tbl_bank(u_config.tbl_bank_q),
      .pslverr_o(pslverr),
      .switch_write(u_config.switch_write),
      .active_bank(active_bank),
      .enable(enable),
      .table_write(u_config.tbl_write && !u_config.tbl_fit),
      .table_bank(u_config.tbl_bank_q),
      .ram_we(u_config.ram_we),
      .tables({
        {params[1], geom[1], rphi_const[1], seed_const[1], rz_const[1], fit_aux[1], nbr_origin[1]},
        {params[0], geom[0], rphi_const[0], seed_const[0], rz_const[0], fit_aux[0], nbr_origin[0]}
      }),
      .fitc_req(fitc_req_i),
      .bank_busy(bank_busy_i),
      .alloc(alloc_i),
      .alloc_bank(in_bank_q)
  );

endmodule
