// Scratch-to-final-store copy request from tpz_tree to one RDO lane
interface tpz_commit_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  commit_t commit;
  logic done;

  modport source(output valid, output commit, input ready, input done);
  modport sink(input valid, input commit, output ready, output done);
endinterface
