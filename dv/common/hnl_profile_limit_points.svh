// Profile fields at the specification's limits

    k: coverpoint profile.k {bins min = {1}; bins max = {K_MAX};}
    m: coverpoint profile.m {bins low = {[1 : 7]}; bins max = {M_MAX};}
    j: coverpoint profile.j {bins four = {4}; bins six = {6};}
    msc: coverpoint profile.msc {bins one = {1}; bins two = {2};}
    w_min: coverpoint (4'(profile.w) - 4'(profile.msc)) {bins at_limit = {1};}
    w_max: coverpoint profile.w {bins at_limit = {W_MAX};}
    t_min: coverpoint (16'(profile.t_len) == 16'(LANES) * (16'(profile.msc) + 16'd1)) {
      bins at_limit = {1'b1};
    }
    t_max: coverpoint profile.t_len {bins at_limit = {T_MAX};}
    wt_max: coverpoint (16'(profile.w) * 16'(profile.t_len)) {bins at_limit = {WT_MAX};}
    iv: coverpoint profile.iv {bins min = {1}; bins max = {IV_MAX};}
    ih: coverpoint profile.ih {bins min = {1}; bins max = {IH_MAX};}
    punct_period: coverpoint profile.punct_period {bins min = {1}; bins max = {PUNCT_PERIOD_MAX};}
    crc: coverpoint profile.crc_sel {
      bins none = {CRC_NONE}; bins crc16 = {CRC_16}; bins crc24 = {CRC_24}; bins crc32 = {CRC_32};
    }
