rtl/common/lk_ram_1r1w.v
rtl/mdp/lk_mdp_hash.v
rtl/mdp/lk_mdp_ssit.v
rtl/mdp/lk_mdp_lfst.v
rtl/mdp/lk_mdp_train.v
rtl/mdp/lk_mdp.v
