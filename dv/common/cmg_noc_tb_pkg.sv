package cmg_noc_tb_pkg;

  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumSources = 4;
  localparam int unsigned NumSinks = 3;

  // source and sink kinds
  localparam int unsigned SrcAgentReq = 0;
  localparam int unsigned SrcAgentRsp = 1;
  localparam int unsigned SrcSliceFwd = 2;
  localparam int unsigned SrcSliceRsp = 3;
  localparam int unsigned SinkSliceReq = 0;
  localparam int unsigned SinkAgentFwd = 1;
  localparam int unsigned SinkAgentRsp = 2;

  // router ports
  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;

endpackage
