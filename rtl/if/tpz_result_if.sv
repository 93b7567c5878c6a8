// Job result from one RDO lane to tpz_tree
interface tpz_result_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  result_t result;

  modport source(output valid, output result, input ready);
  modport sink(input valid, input result, output ready);
endinterface
