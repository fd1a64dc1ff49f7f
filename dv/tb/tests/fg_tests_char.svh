// Characterization runs of the phase currents and the loop command, included in fg_tb_pkg

  function automatic fg_test_base create_char_test(string name);
    case (name)
      default: return null;
    endcase
  endfunction
