// ehn_trk_res.vh: the tracker's victim reserve (doc/units/tracker.rst, Configuration).
// Included inside a module body after its TRK_DEPTH parameter (ehn_trk, which keeps the top
// TRK_VIC_RES entries for back-invalidation victims, and ehn_top, which tells the ingress
// how many requests it may admit); localparams only, no include guard.

// Victim entries: the larger of 2 and TRK_DEPTH / 32 (2 in edge-pair, 4 in soc-cluster)
localparam TRK_VIC_RES = (TRK_DEPTH / 32 < 2) ? 2 : TRK_DEPTH / 32;
// Entries that hold requests: the most the ingress admits
localparam TRK_REQ_ENTRIES = TRK_DEPTH - TRK_VIC_RES;
