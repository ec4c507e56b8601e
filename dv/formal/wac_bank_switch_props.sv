// Bank switch timing and the write lock of banks in use.
`include "wac_formal.svh"

module wac_bank_switch_props
  import wac_pkg::*;
#(
    parameter int unsigned TablesW = 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     psel_i,
    input logic                                     penable_i,
    input logic                                     write_access,
    input logic                                     sel_tbl_data,
    input logic                                     tbl_bank,
    input logic                                     pslverr_o,
    input logic                                     switch_write,
    input logic                                     active_bank,
    input logic                                     enable,
    input logic                                     table_write,
    input logic                                     table_bank,
    input logic      [NumBanksCfg-1:0]              ram_we,
    input logic      [NumBanksCfg-1:0][TablesW-1:0] tables,
    input fitc_req_t                                fitc_req,
    input logic      [NumBanksCfg-1:0]              bank_busy,
    input logic                                     alloc,
    input logic                                     alloc_bank
);

  `WAC_FORMAL_RESET

  logic [NumBanksCfg-1:0] table_we;
  logic [NumBanksCfg-1:0] table_we_q;
  logic [NumBanksCfg-1:0] ram_we_q;

  assign table_we = table_write ? NumBanksCfg'(1) << table_bank : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_we_q <= '0;
      ram_we_q   <= '0;
    end else begin
      table_we_q <= table_we;
      ram_we_q   <= ram_we;
    end
  end

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // PREADY is the synchronized reset, so an access phase follows its own
  // setup phase or an access phase that waited through reset.
  `WAC_REQUIRE(ApbSetupFirst, psel_i && penable_i -> $past(psel_i && (!penable_i || !rst_ni)))
  `WAC_REQUIRE(FitcReadsBusyBank, fitc_req.valid -> bank_busy[fitc_req.bank])

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // verilog_format: off
  `WAC_PROVE(EventBankRegistered, $past(rst_ni) && alloc -> alloc_bank == $past(active_bank) && $past(enable))
  `WAC_PROVE(SwitchAtAccessEnd, $past(rst_ni) -> active_bank == ($past(active_bank) ^ $past(switch_write)))
  `WAC_PROVE(NewEventOldBank,
             $past(rst_ni) && alloc && $past(switch_write) -> alloc_bank == $past(active_bank)
                                                               && alloc_bank != active_bank)
  `WAC_PROVE(NewEventNewBank,
             $past(rst_ni) && $past(rst_ni, 2) && alloc && $past(switch_write, 2) -> alloc_bank == active_bank)
  `WAC_PROVE(BusyBankRefused, write_access && sel_tbl_data && bank_busy[tbl_bank] -> pslverr_o)
  `WAC_PROVE(NewEventBankUnwritten,
             alloc -> !table_we[alloc_bank] && !ram_we[alloc_bank] && !table_we_q[alloc_bank]
                      && !ram_we_q[alloc_bank])

  for (genvar b = 0; b < NumBanksCfg; b++) begin : gen_bank
    `WAC_PROVE(BusyBankUnwritten, bank_busy[b] -> !table_we[b] && !ram_we[b])
    `WAC_PROVE(TablesHeld, $past(rst_ni) && !$past(table_we[b]) -> tables[b] == $past(tables[b]))
  end
  // verilog_format: on

endmodule

`ifndef FORMAL
`ifndef WAC_GATE
bind wac_top wac_bank_switch_props #(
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
) u_bank_switch_props (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .write_access(u_config.write_access),
    .sel_tbl_data(u_config.sel_tbl_data),
    .tbl_bank(u_config.tbl_bank_q),
    .pslverr_o(pslverr_o),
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
    .fitc_req(fitc_req),
    .bank_busy(bank_busy),
    .alloc(u_ingest.alloc),
    .alloc_bank(u_ingest.in_bank_q)
);
`endif
`endif
