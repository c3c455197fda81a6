// Bitwise reference of one signature register, as the specification states it: the data bit XOR stages 7, 9,
// 12 and 16 of x^16 + x^12 + x^9 + x^7 + 1 feeds stage 1, the register shifts toward bit 15.
package sl_model_pkg;

  function automatic bit [15:0] sl_shift(bit [15:0] state, bit data_bit);
    bit feedback = data_bit ^ state[15] ^ state[11] ^ state[8] ^ state[6];
    return {state[14:0], feedback};
  endfunction

  // one cycle of a channel: clear and shift give {15'b0, b}, clear alone 0, shift alone one shift
  function automatic bit [15:0] sl_cycle(bit [15:0] state, bit clear, bit shift, bit data_bit);
    if (clear && shift) return {15'b0, data_bit};
    if (clear) return 16'h0000;
    if (shift) return sl_shift(state, data_bit);
    return state;
  endfunction

  // field-service display of a signature: 0-9 A C F H P U, leftmost character from bits 15:12
  function automatic string sl_display(bit [15:0] signature);
    string chars = "0123456789ACFHPU";
    string text = "";
    for (int digit = 3; digit >= 0; digit--)
    text = {text, chars.substr(signature[4*digit+:4], signature[4*digit+:4])};
    return text;
  endfunction

endpackage
