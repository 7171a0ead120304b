// Vectors of the pack benches: the job rows after the header, the allocation
// records and the memories, and the records built from them

  task automatic load_rest(input int jobs_fd, input string suffix, input int n_coded,
                           input int n_expect);
    int fd, r;
    jobs = new[num_jobs];
    for (int j = 0; j < num_jobs; j++) begin
      for (int f = 0; f < int'(NumFields); f++) r = $fscanf(jobs_fd, "%h", jobs[j][f]);
    end
    $fclose(jobs_fd);
    fd = $fopen({dir, "/alloc", suffix, ".txt"}, "r");
    r = $fscanf(fd, "%d", num_allocs);
    allocs = new[num_allocs];
    for (int i = 0; i < num_allocs; i++) begin
      for (int f = 0; f < 10; f++) r = $fscanf(fd, "%h", allocs[i][f]);
    end
    $fclose(fd);
    if (n_coded > 0) $readmemh({dir, "/coded", suffix, ".hex"}, coded_mem, 0, n_coded - 1);
    $readmemh({dir, "/expect", suffix, ".hex"}, expect_mem, 0, n_expect - 1);
  endtask

  function automatic pack_job_t job_record(input int j);
    pack_job_t p;
    p = '0;
    p.ctx = CtxW'(jobs[j][FCtx]);
    p.epoch = EpochW'(j);
    p.slot = SlotW'(jobs[j][FSlot]);
    p.seg_num = jobs[j][FSeg];
    p.lines = LineCntW'(jobs[j][FLines]);
    p.flags = seg_flags_t'(jobs[j][FFlags]);
    p.sat_count = jobs[j][FSat];
    p.stuck_count = 16'(jobs[j][FStuck]);
    p.geom.w8_m1 = 8'(jobs[j][FW8] - 1);
    p.geom.nb_m1 = 8'(jobs[j][FNb] - 1);
    p.geom.ls = LsW'(jobs[j][FLs]);
    p.geom.lxy = LxyW'(jobs[j][FLxy]);
    p.geom.order = ORDER_BIP;
    p.geom.prog = prog_e'(jobs[j][FProg]);
    p.cfg.filter = filter_e'(jobs[j][FFilter]);
    p.cfg.lossless = jobs[j][FLossless][0];
    p.cfg.layers_m1 = LayerW'(jobs[j][FLayers]);
    p.cfg.roi_en = jobs[j][FRoi][0];
    p.cfg.budget = jobs[j][FBudget];
    p.cfg.bin_cap = BinCapW'(jobs[j][FBinCap]);
    p.cfg.roi_gc0 = 8'(jobs[j][FGc0]);
    p.cfg.roi_gc1 = 8'(jobs[j][FGc1]);
    p.cfg.roi_gr0 = 3'(jobs[j][FGr0]);
    p.cfg.roi_gr1 = 3'(jobs[j][FGr1]);
    p.cfg.sat_level = 16'hFFFF;
    p.cfg.stuck_band = '0;
    return p;
  endfunction

  function automatic alloc_t alloc_record(input int i);
    alloc_t a;
    a.ctx   = CtxW'(allocs[i][0]);
    a.slot  = SlotW'(allocs[i][1]);
    a.group = GroupW'(allocs[i][2]);
    a.top   = BitplaneW'(allocs[i][3]);
    for (int l = 0; l < 4; l++) a.layer_cut[l] = ChunkW'(allocs[i][4+l]);
    a.last = allocs[i][8][0];
    a.stub = allocs[i][9][0];
    return a;
  endfunction
