#ifndef NB_MODEL_H
#define NB_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* state: registers at reset values, no model, epoch 0, counters clear */
void nbm_init(int build, int num_trees);

/* an APB write that the block accepted, at its byte address */
void nbm_reg_write(int addr, int data);

/* the commit took effect: shadow to active, epoch + 1, model valid */
void nbm_commit(void);

/* pure functions of the specification */
void nbm_features(const svBitVecVal *payload, svBitVecVal *features);
int nbm_tree_leaf(const svBitVecVal *record, const svBitVecVal *features);
int nbm_tree_class_of(const svBitVecVal *record);
int nbm_sat_score(int sum);

/* scores of the active model for a feature vector, 4 x 18 bits */
void nbm_scores(const svBitVecVal *features, svBitVecVal *scores);

/* decision for scores, advancing the prescale counters as a live event would */
void nbm_decide(const svBitVecVal *scores, int errored, int playback, const svBitVecVal *due_in,
                svBitVecVal *word, svBit *accept, svBitVecVal *due);

/* a whole event: payload to decision, with the current epoch
   cause holds the link fault causes the testbench injected (0 for a clean event) */
void nbm_event(const svBitVecVal *payload, int cause, int playback, const svBitVecVal *due_in,
               svBitVecVal *word, svBit *accept, svBit *error, int *epoch, svBitVecVal *scores,
               svBitVecVal *due);

#ifdef __cplusplus
}
#endif

#endif
