// Proof sizes

package gft_formal_pkg;
  import gft_pkg::*;

  // Build a 16-cell buffer from the small corner
  function automatic gft_cfg_t cell_cfg();
    gft_cfg_t cfg;
    cfg = GftCfgSmall;
    cfg.buffer_bytes = 16 * CellBytes;
    return cfg;
  endfunction

  // Recover with a history of four on two streams
  function automatic gft_cfg_t frer_cfg();
    gft_cfg_t cfg;
    cfg = GftCfgSmall;
    cfg.frer_history = 4;
    cfg.num_streams = 2;
    return cfg;
  endfunction

  localparam gft_cfg_t FormalCellCfg = cell_cfg();
  localparam gft_cfg_t FormalGateCfg = GftCfgSmall;
  localparam gft_cfg_t FormalFrerCfg = frer_cfg();

endpackage
