# =============================================================================
# lat_release_ram.sby : frame release through the RAM queues
# =============================================================================

# The release buffer and block queue are built with 12 entries each and a
# macro threshold of 256 bits, so both queues run through pz_ram_sp and the
# 64x256 macro model, as in the builds. The buffer and queue tasks take
# pz_fifo alone at each queue's width (34 and 124 bits, the block queue with
# its head register), with free pushes and pops that never push when full
# or pop when empty, and a freely chosen entry followed to the head. They
# prove by k-induction that the full flag follows the count, the head is
# valid whenever an entry is held, and every entry reaches the head in order
# with its data. The invariants tie each slot of the input end, the RAM, the
# pair being read and the output end to its place from the head, the pointers
# to the counts, the macro port to the slot, and the output end to the
# entries behind it. Both close by induction at depth 2, one step.
#
# The release and reach tasks take the whole unit with both queues in RAM,
# frames of one or two beats due two cycles apart and queued 8 to 23 cycles
# ahead, and status and tag tied to zero. The release task proves to a depth
# of 18 cycles, with the sink's full and pop free, that every frame starts in
# the cycle before its due cycle and that each beat leaves one cycle after the
# one before, with its own frame and beat number, pushed unless cut. Within
# the bound two frames leave end to end (cycle 12), and the block queue and
# the beat buffer each read a pair back from RAM (cycles 15 and 17). The
# reach task, with the sink always ready, covers a beat read back from the
# buffer's RAM leaving (cycle 23) and a block read back from the queue's RAM
# starting (cycle 30), and checks every property on those traces.

[tasks]
buffer
queue
release
reach

[options]
buffer: mode prove
buffer: depth 2
queue: mode prove
queue: depth 2
release: mode bmc
release: depth 18
reach: mode cover
reach: depth 31
reach: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
queue_names = ["phase", "in_head", "in_tail", "in_count", "out_head", "out_tail", "out_count",
               "ram_write", "ram_read", "ram_pairs", "ram_pairs_zero", "ram_pairs_one", "ram_pending",
               "ram_store", "ram_load", "ram_en", "ram_we", "ram_addr", "ram_rdata"]
if task in ("buffer", "queue"):
    width, head = (34, 0) if task == "buffer" else (124, 1)
    output(f"read_slang --ignore-assertions pz_ram_sp.sv fakeram7_64x256.sv pz_fifo.sv --top pz_fifo "
           f"-G WIDTH={width} -G DEPTH=12 -G MACRO_BITS=256 -G HEAD_REG={head}")
    output("proc")
    output("memory_map")
    output("cd pz_fifo")
    points = ["count"]
    for name in queue_names:
        output(f"rename g_ram.{name} {name}")
        points.append(name)
    for i in range(8):
        output(f"rename g_ram.in_queue[{i}] in_queue{i}")
        output(f"rename g_ram.out_queue[{i}] out_queue{i}")
        points += [f"in_queue{i}", f"out_queue{i}"]
    for a in range(6):
        output(f"rename g_ram.u_ram.g_64x256.g_row[0].g_col[0].u_macro.mem[{a}] ram_word{a}")
        points.append(f"ram_word{a}")
    output("cd ..")
    output("expose " + " ".join(f"pz_fifo/w:{p}" for p in points))
    output(f"read_slang fv_release_ram_queue.sv fv_release_ram_fifo.sv --top fv_release_ram_fifo "
           f"-G WIDTH={width} -G DEPTH=12")
    output("prep -top fv_release_ram_fifo")
else:
    output("read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv fakeram7_64x256.sv pz_fifo.sv pz_out_release.sv "
           "--top pz_out_release -G BEATS=12 -G BLOCKS=12 -G MACRO_BITS=256 -G SOFT=0")
    output("cd pz_out_release")
    points = ["start", "state", "buffer_full", "queue_full", "buffer_pop",
              "buffer_valid", "buffer_head", "blk_head_valid", "blk_head"]
    for prefix, unit in (("buffer", "u_buffer"), ("queue", "u_blocks")):
        for name in ("ram_load", "out_count"):
            short = name.replace("ram_", "")
            output(f"rename {unit}.g_ram.{name} {prefix}_{short}")
            points.append(f"{prefix}_{short}")
    output("cd ..")
    output("expose " + " ".join(f"pz_out_release/w:{p}" for p in points))
    cuts = 1 if task == "release" else 0
    output(f"read_slang pz_pkg.sv fv_lat_release_ram.sv --top fv_lat_release_ram -G CUTS={cuts}")
    output("prep -top fv_lat_release_ram")
--pycode-end--
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/pz_fifo.sv
../../rtl/pz_out_release.sv
fv_release_ram_queue.sv
fv_release_ram_fifo.sv
fv_lat_release_ram.sv
