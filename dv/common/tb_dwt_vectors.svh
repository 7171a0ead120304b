// Readers of the vector files gen.py writes for the hdwt, vdwt and dwt benches

  typedef struct {
    coef_beat_t beat;
    bit blk_end;
    int seg;
  } beat_t;

  function automatic geom_t make_geom(int w8m1, int nbm1, int lxy);
    make_geom = '0;
    make_geom.w8_m1 = 8'(w8m1);
    make_geom.nb_m1 = 8'(nbm1);
    make_geom.lxy = 2'(lxy);
  endfunction

  // one line of a .beats file
  function automatic beat_t read_beat(int fd);
    int code;
    int v[13];
    beat_t b;
    code = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9],
        v[10],
        v[11],
        v[12]
    );
    b.beat = '0;
    b.beat.ctx = CtxW'(v[0]);
    b.beat.slot = SlotW'(v[1]);
    b.beat.filter = filter_e'(v[2]);
    b.beat.seg_end = v[3][0];
    b.beat.line = LineW'(v[4]);
    b.beat.col = ColW'(v[5]);
    b.beat.band = BandW'(v[6]);
    b.beat.two = v[7][0];
    b.beat.pix_last = v[8][0];
    b.beat.coef1 = v[9];
    b.beat.coef0 = v[10];
    b.blk_end = v[11][0];
    b.seg = v[12];
    return b;
  endfunction

  // one line of a .jobs file, without the geometry of its context
  function automatic vdwt_job_t read_job(int fd, output int ctx, output int seg, output int lines);
    int code, sslot, cslot, bb, last, filt, ep;
    string tag;
    code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d", tag, ctx, seg, sslot, cslot, bb, last,
                   lines, filt, ep);
    read_job = '0;
    read_job.ctx = CtxW'(ctx);
    read_job.epoch = EpochW'(ep);
    read_job.seg_slot = SlotW'(sslot);
    read_job.coef_slot = SlotW'(cslot);
    read_job.band_blk = BandBlkW'(bb);
    read_job.last_blk = last[0];
    read_job.lines = LineCntW'(lines);
    read_job.filter = filter_e'(filt);
  endfunction
