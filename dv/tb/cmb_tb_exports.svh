// Build facts that every harness top exports to the C++ harness.
  export "DPI-C" function cmb_tb_num_inst;
  export "DPI-C" function cmb_tb_num_rom;
  export "DPI-C" function cmb_tb_options;
  export "DPI-C" function cmb_tb_fabric_lat;
  export "DPI-C" function cmb_tb_inst_field;
  export "DPI-C" function cmb_tb_inst_col_map;
  export "DPI-C" function cmb_tb_inst_bit_map;
  export "DPI-C" function cmb_tb_rom_field;

  function automatic int cmb_tb_num_inst();
    return int'(N);
  endfunction

  function automatic int cmb_tb_num_rom();
    return int'(R);
  endfunction

  function automatic int cmb_tb_options();
    return {
      27'd0,
      HAS_TRANSPARENT,
      HAS_APB,
      HAS_ROM,
      HAS_DIAG,
      HAS_REPAIR
    };
  endfunction

  function automatic int cmb_tb_fabric_lat();
    return int'(fabric_levels(N));
  endfunction

  // Field codes follow the order of inst_cfg_t
  function automatic int cmb_tb_inst_field(input int inst, input int field);
    inst_cfg_t cfg;
    if (inst < 0 || inst >= int'(N)) return -1;
    cfg = cmb_cfg_pkg::INST[inst];
    case (field)
      0: return int'(cfg.depth);
      1: return int'(cfg.banks);
      2: return int'(cfg.rows);
      3: return int'(cfg.colmux);
      4: return int'(cfg.width);
      5: return int'(cfg.read_lat);
      6: return int'(cfg.ecc);
      7: return int'(cfg.byte_write);
      8: return int'(cfg.spare_rows);
      9: return int'(cfg.spare_cols);
      10: return int'(cfg.weight);
      default: return -1;
    endcase
  endfunction

  function automatic int cmb_tb_inst_col_map(input int inst, input int col);
    if (inst < 0 || inst >= int'(N) || col < 0 || col >= int'(MAX_COLMUX)) return -1;
    return int'(cmb_cfg_pkg::INST[inst].col_map[col]);
  endfunction

  function automatic int cmb_tb_inst_bit_map(input int inst, input int bit_index);
    if (inst < 0 || inst >= int'(N) || bit_index < 0 || bit_index >= int'(DATA_W_MAX)) return -1;
    return int'(cmb_cfg_pkg::INST[inst].bit_map[bit_index]);
  endfunction

  function automatic int cmb_tb_rom_field(input int rom, input int field);
    rom_cfg_t cfg;
    if (rom < 0 || rom >= int'(R)) return -1;
    cfg = cmb_cfg_pkg::ROM[rom];
    case (field)
      0: return int'(cfg.depth);
      1: return int'(cfg.width);
      2: return int'(cfg.read_lat);
      default: return -1;
    endcase
  endfunction
