// DUT APB port connections

      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
