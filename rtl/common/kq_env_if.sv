// =============================================================================
// kq_env_if.sv : envelope copy reads and descriptor table
// =============================================================================

interface kq_env_if;
  import kq_pkg::*;

  // line read, data EnvRdLatency cycles later
  logic                             rd_valid;
  logic      [EnvLineAddrWidth-1:0] rd_line;
  logic      [     2*LineWidth-1:0] rd_data;

  // descriptor table and count
  env_desc_t [       NumEnvIds-1:0] desc;
  logic      [      EnvIdWidth-1:0] count;

  modport memory(input rd_valid, input rd_line, output rd_data, output desc, output count);
  modport engine(output rd_valid, output rd_line, input rd_data);
  modport decoder(input desc, input count);
endinterface
