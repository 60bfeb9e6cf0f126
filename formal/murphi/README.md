# Protocol models of the pending table

The pending table of `thy_hist_rmw`, the clear engine and the bank states are checked in Murphi with `rumur` at the smallest size at which requests collide: two table entries, two banks of two 128-bit words, two lanes per word, a bin maximum of two and a lane count maximum of two. Both models check the same properties. A word never has two transactions outstanding, counting table reads and writes and clear bursts. Memory plus the table's counts and unanswered writes equals the increments accepted less those lost and saturated, for every bin. A bank's outstanding count equals the increments of that bank still held anywhere in the block, and a bank that is not active or draining holds none of them. Rumur's deadlock check runs on every model, and its liveness check shows that from every state the FIFO head, every draining bank, every clear and the table can still finish.

`thy_hist_pipeline.m` steps the table one clock per rule. The update at the FIFO head is looked up against the registered tags, the write issue has its two stages, the data RAM's single write port holds R returns back in a write-back cycle, and an update that meets an R return, a write issue, a B return or an error on the same entry takes the outcome that the specification gives. Records enter the pipelines between clocks, because the pipelines have any latency, and the clear is one step that asserts that no table transaction is on the bank.

`thy_hist_message.m` keeps updates, AR, R, AW with its W beats, and B as messages. The slave answers reads and takes writes in any order across IDs and in order on the clear's ID, and any response can be an error. It holds the clear engine with two bursts outstanding, the six bank states, the swap, `ENABLE` and base writes.

## Running

You run every check with `formal/murphi/run.sh`. It installs the Debian package `rumur` when it is missing, generates and compiles a verifier for each run in `MURPHI_BUILD` (default `build/murphi`), and fails when a run fails, times out after `MURPHI_LIMIT` seconds (300) or cannot be built. Each verifier uses `MURPHI_THREADS` threads (2).

| Run | Model | Bounds | Result | Leaves out |
|---|---|---|---|---|
| `pipeline_frames` | pipeline | 5 records per frame, one frame open at a time | pass | swaps, a miss with no free entry |
| `pipeline_swaps` | pipeline | 2 records per frame, swaps | pass | saturation and full counts across a swap |
| `message_frames` | message | 3 records per frame, one frame open at a time | pass | swaps, a miss with no free entry |
| `message_swaps` | message | 2 records per frame, swaps | pass | saturation across a swap |
| `pipeline_saturated_at_issue` | pipeline | saturated increments counted in the second stage | counterexample | |
| `message_saturated_at_issue` | message | saturated increments counted at the write issue | counterexample | |
| `message_clear_dirty_at_error` | message | the clear ends at its first error | counterexample | |
| `message_base_write_in_clear` | message | a base write is taken while a clear runs | counterexample | |

The last four runs set a constant of the model back to the rule as first written and pass only when the checker still finds the counterexample, so the models keep the power to catch each of those faults. Cover statements fail a run that never reaches a saturated write, a full lane count, a miss with no free entry (swap runs), a hit that meets each table event, an R return held back by a write-back, a failed clear, or a swap that waits for a clear.

Neither model has AXI backpressure on the read channel, reset, the write arbiter's priority rule (the message model lets either writer go first), the counters or interrupts. The pipeline model also leaves out backpressure on the write channel and the bank error flags, and the message model leaves out cycle timing. An update FIFO of one slot and a write channel of two transactions are modeled. A liveness check cannot show that R returns are never held back for ever by back-to-back write-backs, because it only asks that some path finishes.
