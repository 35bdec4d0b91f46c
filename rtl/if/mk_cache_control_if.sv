interface mk_cache_control_if;
  import mk_pkg::*;

  logic enable;
  logic [CACHE_WAYS-1:0] way_enable;
  logic invalidate;
  logic way_change_busy;

  modport regs(output enable, output way_enable, output invalidate, input way_change_busy);

  modport cache(input enable, input way_enable, input invalidate, output way_change_busy);

  modport port(input enable, input invalidate);

endinterface
