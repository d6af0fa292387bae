// Bus words for the NoC test benches.

// The tags are taken as int and cut to their field widths.
/* verilator lint_off UNUSEDSIGNAL */
package bz_noc_tb_pkg;
  import bz_pkg::*;
  import bz_noc_pkg::*;

  function automatic glb_word_t random_word();
    glb_word_t word;
    for (int part = 0; part < GLB_WORD_W / 32; part++) begin
      word[part*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic bz_ifmap_word_t ifmap_word(noc_kind_e kind, noc_cfg_e cfg_kind, int row_tag,
                                                int col_grp, int col_row, glb_word_t data);
    bz_ifmap_word_t word;
    word.kind    = kind;
    word.cfg     = cfg_kind;
    word.row_tag = GROUP_W'(row_tag);
    word.col_grp = GROUP_W'(col_grp);
    word.col_row = IMG_W'(col_row);
    word.data    = data;
    return word;
  endfunction

  function automatic bz_filter_word_t filter_word(noc_kind_e kind, int row_tag, int col_tag,
                                                  glb_word_t data);
    bz_filter_word_t word;
    word.kind    = kind;
    word.row_tag = ROW_IDX_W'(row_tag);
    word.col_tag = MBLK_W'(col_tag);
    word.data    = data;
    return word;
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
