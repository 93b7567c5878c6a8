// Job issue from tpz_tree to one RDO lane
interface tpz_job_if;
  import tpz_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport source(output valid, output job, input ready);
  modport sink(input valid, input job, output ready);
endinterface
