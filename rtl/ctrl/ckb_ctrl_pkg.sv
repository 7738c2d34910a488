// Reset values of the per-port configuration, shared by the shadow and active copies.
package ckb_ctrl_pkg;
  import ckb_pkg::*;

  // One window covering the whole address space, the rest disabled. The engine pools
  // are split evenly between the ports, so the caps of every port sum to the pool.
  function automatic ckb_port_cfg_t port_cfg_reset(input int unsigned num_ports);
    ckb_port_cfg_t cfg;
    cfg = '0;
    cfg.dmode = DMODE_PER_ID;
    cfg.qos.weight = 4'd1;
    cfg.qos.wr_trk_cap = TrkW'(NumWrTrk / num_ports);
    cfg.qos.rd_trk_cap = TrkW'(NumRdTrk / num_ports);
    cfg.qos.wr_slot_cap = WrSlotW'(NumWrSlot / num_ports);
    cfg.qos.rd_slot_cap = (RdSlotW + 1)'(NumRdSlot / num_ports);
    cfg.win[0].en = 1'b1;
    cfg.win[0].size_log2 = 6'(AddrW);
    return cfg;
  endfunction

endpackage
