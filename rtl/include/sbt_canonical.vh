// Low VA bits sign-extended to a canonical 64-bit address

function automatic [SBT_ADDR_W-1:0] sbt_canonical;
  input [SBT_ADDR_W-1:0] addr;
  input [1:0] va_code;
  begin
    case (va_code)
      SBT_VA_39: sbt_canonical = {{(SBT_ADDR_W - 39) {addr[38]}}, addr[38:0]};
      SBT_VA_48: sbt_canonical = {{(SBT_ADDR_W - 48) {addr[47]}}, addr[47:0]};
      SBT_VA_57: sbt_canonical = {{(SBT_ADDR_W - 57) {addr[56]}}, addr[56:0]};
      default:   sbt_canonical = addr;
    endcase
  end
endfunction
