// Proof sizes

package gft_formal_pkg;
  import gft_pkg::*;

  // Size the cell manager's buffer, 16 cells unless a job asks for fewer
`ifdef GFT_FORMAL_CELLS
  localparam int unsigned FormalCells = `GFT_FORMAL_CELLS;
`else
  localparam int unsigned FormalCells = 16;
`endif

  // Build the cell manager's buffer from the small corner
  function automatic gft_cfg_t cell_cfg();
    gft_cfg_t cfg;
    cfg = GftCfgSmall;
    cfg.buffer_bytes = FormalCells * CellBytes;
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
