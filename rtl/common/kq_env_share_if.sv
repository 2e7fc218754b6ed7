// =============================================================================
// kq_env_share_if.sv : envelope lock and count to the channel copies
// =============================================================================

interface kq_env_share_if;
  import kq_pkg::*;

  logic                  locked;
  logic [EnvIdWidth-1:0] count;

  modport source(output locked, output count);
  modport copy(input locked, input count);
endinterface
