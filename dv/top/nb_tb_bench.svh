// object build
localparam build_e TbBuild = BuildObject;
localparam int TbLinks = ObjLinks;
localparam int TbLinkWidth = ObjLinkWidth;
localparam int TbClasses = NumClasses;

// decision latency from the last beat, before the output delay
localparam int LatencySpec = 22;
localparam int LatencyLimit = 32;

// this bench folder, as found on the include path
localparam string BenchFile = `__FILE__;
