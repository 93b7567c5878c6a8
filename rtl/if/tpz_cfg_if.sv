// Configuration ring and rate tables, read by tag and bank
interface tpz_cfg_if;
  import tpz_pkg::*;

  cfg_t ring[RingDepth];
  tables_t tables[NumBanks];

  modport ctl(output ring, output tables);
  modport unit(input ring, input tables);
endinterface
