// tower build
localparam build_e TbBuild = BuildTower;
localparam int TbLinks = TwrLinks;
localparam int TbLinkWidth = TwrLinkWidth;
localparam int TbClasses = 1;

// decision latency from the last beat, before the output delay
localparam int LatencySpec = 15;
localparam int LatencyLimit = 16;

// this bench folder, as found on the include path
localparam string BenchFile = `__FILE__;
