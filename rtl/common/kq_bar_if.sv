// =============================================================================
// kq_bar_if.sv : one channel port of the barrier
// =============================================================================

interface kq_bar_if;
  import kq_pkg::*;

  // channel to barrier
  logic                    arrive;
  logic [ NumChannels-1:0] mask;
  logic [TimeoutWidth-1:0] timeout;
  logic                    failed;

  // barrier to channel
  logic                    release_go;
  logic                    timed_out;
  logic                    member_failed;

  modport channel(
      output arrive,
      output mask,
      output timeout,
      output failed,
      input release_go,
      input timed_out,
      input member_failed
  );
  modport barrier(
      input arrive,
      input mask,
      input timeout,
      input failed,
      output release_go,
      output timed_out,
      output member_failed
  );
endinterface
