-f syn/stk_port_pnr.f
syn/stk_port_axi_rest.sv
