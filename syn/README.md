# Whole-design synthesis

`make synth` synthesizes both builds with Yosys (slang front end) on the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 °C) and times them with OpenSTA at 2222 ps. It reads the same file lists as simulation (`rtl/cie_large.f`, `rtl/cie_small.f`) without the checkers, plus `syn/macros.f`, which adds the macro tiling and the macro models. `make synth-large` and `make synth-small` run one build. The target runs outside CI and needs `FLOW_HOME` pointing at an OpenROAD flow with the ASAP7 platform.

Each build writes its results to `build/synth/<build>/`:

| File | Contents |
|---|---|
| `report.txt` | standard-cell area per unit, macros, masked-unit ratio, setup summary and worst endpoints |
| `cie_top.v` | hierarchical netlist |
| `stat.txt`, `stat.json` | Yosys cell statistics per module |
| `sta.log` | OpenSTA log with the worst path in full |
| `yosys.log` | synthesis log |

## Flow

The units below `cie_top`, the DRBG of the randomness unit and each AES stage are kept as modules, and everything below them is flattened. Area is summed per unit from the kept modules. ABC maps each module for the clock period with the default delay script of the `abc` pass.

Every array of more than 4,096 bits is mapped to macros by the RAM wrappers when the flow defines `CIE_RAM_MACROS`, and synthesis stops if a larger array is left in flops. Two-port arrays use the 1R1W register-file macros (`fakeregfile_128x64`, `fakeregfile_64x64`, `fakeregfile_32x46`). One-port arrays use the SRAM macros (`fakeram7_128x64`, `fakeram_32x46`, `fakeram_256x128`, `fakeram7_64x256`). The wrapper picks the shape with the least total macro area and tiles it in width and depth. Smaller arrays stay in flops.

The macro models in `syn/macros/` hold their read data until the next read, as the flop model does. The platform's own Verilog models differ (they drive X on an idle cycle, and the register-file model has one port), so they are not used. `make test-ram` compares the macro tiling with the flop model for every shape used, and `make synth` runs it first.

## Timing constraints

The clock is 2222 ps. The LLC, memory and APB ports get a third of the cycle outside the engine on each side, because no budget is agreed with the neighbours yet. The raw entropy bit is asynchronous and is not timed.

Only data pins are timed, because the reset tree is not buffered before placement. Recovery and removal checks are off, and paths from `rst_ni` and from the reset synchronizer are false paths. The synchronized reset also gates some ready outputs, so those uses must be timed after reset buffering.

## Checks

`make synth` fails when a tool, the platform or a library is missing, when an array above the limit is left in flops, when a line of the timing log is not understood or a section is missing, and when the masked derivation unit with its DRBG takes 15% or more of the small build's standard-cell area. The masked figure counts the masked derivation unit (`u_mdu`) and the randomness unit's DRBG (`u_rng.u_drbg`, with its Trivium cores), without the health tests and the seed pool.

## Results

Both builds were measured with `make synth-large` and `make synth-small` (Yosys 0.69, OpenSTA 3.1.0), on a machine shared with other jobs.

| Figure | Large build | Small build |
|---|---|---|
| Run time, synthesis and timing | 43 min 12 s and 2 min 16 s | 16 min 39 s and 59 s |
| Standard-cell area | 127,516 µm², 1,064,712 cells | 59,211 µm², 488,935 cells |
| AES pipeline share of that area | 68.8% | 68.0% |
| Macros | 123, 13,681 µm² | 41, 5,611 µm² |
| Masked derivation unit and DRBG | 4,484 µm², 3.5% | 2,864 µm², 4.8% (limit 15%) |
| Worst setup slack | −6,533 ps | −229 ps |

On the small build, both groups of failing endpoints end behind a single unbuffered cell that drives a large load. An inverter in the key store drives the address pins of all 24 key-share macros (776 ps on that cell, from an APB input), and a gate in the AXI front end drives the tracker's allocation logic (1,232 ps on that cell). Every other endpoint meets 2222 ps with at least 125 ps of slack. The large build fails on at least 5,000 endpoints, led by wide register enables in the tracker, the memory port and the AXI front end. Buffering is left to the placement flow, so these figures are pessimistic for high-fanout nets.
