# =============================================================================
# sre_formal_heavy.sby : proof and cover tasks of the heavy part
# =============================================================================
[tasks]
prove            seq proof
prove_packets    seq proof
prove_bytes      seq proof
cover            seq covers
arith_plain      arith
arith_grow       arith
arith_charge     arith
arith_fresh      arith
arith_flags      arith

[options]
proof: mode prove
proof: depth 4
covers: mode cover
covers: depth 12
# a one-step check from a free state is complete for combinational logic
arith: mode bmc
arith: depth 1
timeout 2400

[engines]
smtbmc bitwuzla

[script]
prove:         read_slang -f sre_formal_heavy.f
prove_packets: read_slang -f sre_formal_heavy.f -G COUNT_MODES=0
prove_bytes:   read_slang -f sre_formal_heavy.f -G COUNT_MODES=1
cover:         read_slang -f sre_formal_heavy.f -G COVERS=1
arith_plain:   read_slang -f sre_formal_heavy.f -G ARITHMETIC=1
arith_grow:    read_slang -f sre_formal_heavy.f -G ARITHMETIC=2
arith_charge:  read_slang -f sre_formal_heavy.f -G ARITHMETIC=4
arith_fresh:   read_slang -f sre_formal_heavy.f -G ARITHMETIC=8
arith_flags:   read_slang -f sre_formal_heavy.f -G ARITHMETIC=16
prep -top sre_formal_heavy
# The HF sums, tests and vote+ order become free values here, bound by the
# relations that the arith tasks prove of sre_heavy_fetch.
seq: select -assert-count 14 w:u_heavy.hf_sum_plain w:u_heavy.hf_overflow_plain w:u_heavy.hf_sum_grow w:u_heavy.hf_overflow_grow w:u_heavy.hf_sum_fresh w:u_heavy.hf_minus_plain w:u_heavy.hf_minus_charge w:u_heavy.hf_evict_plain w:u_heavy.hf_evict_grow w:u_heavy.hf_evict_charge w:u_heavy.hf_evict_fresh w:u_heavy.hf_min_plain w:u_heavy.hf_min_grow w:u_heavy.hf_min_fresh
seq: cutpoint w:u_heavy.hf_sum_plain w:u_heavy.hf_overflow_plain w:u_heavy.hf_sum_grow w:u_heavy.hf_overflow_grow w:u_heavy.hf_sum_fresh w:u_heavy.hf_minus_plain w:u_heavy.hf_minus_charge w:u_heavy.hf_evict_plain w:u_heavy.hf_evict_grow w:u_heavy.hf_evict_charge w:u_heavy.hf_evict_fresh w:u_heavy.hf_min_plain w:u_heavy.hf_min_grow w:u_heavy.hf_min_fresh
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/core/sre_heavy_fetch.v
rtl/core/sre_heavy_order.v
rtl/core/sre_heavy_tests.v
rtl/core/sre_heavy_decide.v
rtl/core/sre_heavy_store.v
rtl/core/sre_heavy.v
dv/formal/sre_formal_heavy.sv
dv/formal/sre_formal_heavy.f
