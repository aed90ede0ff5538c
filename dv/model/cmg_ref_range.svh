  // launch of RANGE_ADD, RANGE_BEGIN or BARRIER
  function automatic void range_launch(int unsigned t, int unsigned w, logic [6:0] offset,
                                       logic [DataW-1:0] data);
    window_t now = win[t][w];
    logic [RangeSizeW:0] size;
    case (offset)
      WinRangeAdd: begin
        logic [RangeAddrW:0] last;
        logic [DomainW-1:0] domain = data[CmdDomainLsb+:DomainW];
        bit misuse;
        size = arg[t][w][0] > 64'h1_0000_0000 ? '1 : arg[t][w][0][RangeSizeW:0];
        last = {1'b0, data[RangeAddrW-1:0]} + size - 1;
        misuse = arg[t][w][0] == 0 || arg[t][w][0] > 64'h1_0000_0000 || last[RangeAddrW] ||
            domain >= DomainsPerSlice * NumSlices;
        if (now.state == WinCollect) begin
          if (misuse || domain != now.domain || now.items == MaxRangeItems) begin
            win[t][w].state = WinPending;
            win[t][w].op = OpFinal;
            win[t][w].final_code = StMisuse;
          end else begin
            win[t][w].items++;
          end
        end else if (misuse) begin
          win[t][w].state = WinDone;
          win[t][w].code = StMisuse;
        end else begin
          win[t][w].state = WinCollect;
          win[t][w].items = 1;
          win[t][w].domain = domain;
        end
      end
      WinRangeBegin: begin
        if (now.state == WinCollect) begin
          win[t][w].state = WinPending;
          win[t][w].op = OpFinal;
          win[t][w].final_code = StUnsupported;
        end else begin
          win[t][w].state = WinDone;
          win[t][w].code = StMisuse;
        end
      end
      WinBarrier: begin
        logic [BarrierW-1:0] barrier = data[CmdBarrierLsb+:BarrierW];
        logic [MemberW-1:0] members = data[CmdMembersLsb+:MemberW];
        win[t][w].state = WinDone;
        win[t][w].code = StMisuse;
        if (members != 0 && members <= NumTiles && (barrier >> 6) < NumSlices) begin
          win[t][w].state = WinPending;
          win[t][w].op = OpFinal;
          win[t][w].final_code = StUnsupported;
        end
      end
      default: ;
    endcase
  endfunction
