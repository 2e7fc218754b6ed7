// =============================================================================
// kq_gate_full.vlt : Verilator settings for the linked netlist
// =============================================================================

`verilator_config

// Keep the channel netlist a module of its own, so that its code is generated
// and compiled once for the eight slots instead of once per slot.
no_inline -module "kq_channel?kq_channel_syn?u_channel"
