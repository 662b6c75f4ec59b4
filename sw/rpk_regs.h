#ifndef RPK_REGS_H
#define RPK_REGS_H

#include <stdint.h>

/* control page */
#define RPK_ID                  0x000u
#define RPK_VERSION             0x004u
#define RPK_CTRL                0x008u
#define RPK_STATUS              0x00Cu
#define RPK_SLOT_ZEROIZE        0x010u
#define RPK_ALARM               0x014u
#define RPK_SLOT_STATUS(s)      (0x040u + 4u * (s))
#define RPK_ERRCNT(code)        (0x080u + 4u * (code))

#define RPK_ID_VALUE            0x52504B41u
#define RPK_VERSION_VALUE       0x00010000u

#define RPK_CTRL_ENGINE_ABORT   (1u << 0)

#define RPK_STATUS_ZEROIZED     (1u << 0)
#define RPK_STATUS_ALARM        (1u << 1)
#define RPK_STATUS_ABORTING     (1u << 2)
#define RPK_STATUS_DMA_IDLE     (1u << 3)
#define RPK_STATUS_CAUSE(v)     (((v) >> 8) & 0xFFu)

#define RPK_SLOT_ZEROIZE_SLOT(s) (1u << (s))
#define RPK_SLOT_ZEROIZE_ALL    (1u << 8)

#define RPK_ALARM_ON            (1u << 0)
#define RPK_ALARM_CAUSE(v)      (((v) >> 8) & 0xFFu)

#define RPK_SLOT_VALID          (1u << 0)
#define RPK_SLOT_ERROR          (1u << 1)
#define RPK_SLOT_LOADING        (1u << 2)
#define RPK_SLOT_LOCKED         (1u << 3)
#define RPK_SLOT_TYPE(v)        (((v) >> 4) & 0xFu)
#define RPK_SLOT_CLASS(v)       (((v) >> 8) & 0xFFu)
#define RPK_SLOT_GENERATION(v)  (((v) >> 16) & 0xFFFFu)

/* alarm causes */
#define RPK_CAUSE_STATE         0x01u
#define RPK_CAUSE_COUNTER       0x02u
#define RPK_CAUSE_SWAP          0x03u
#define RPK_CAUSE_ECC           0x04u
#define RPK_CAUSE_GATE          0x05u
#define RPK_CAUSE_PARITY        0x06u
#define RPK_CAUSE_CMD           0x07u
#define RPK_CAUSE_SPAN          0x08u

/* key port header word, followed by the key fields */
#define RPK_KEY_TYPE_RSA_CRT    1u
#define RPK_KEY_TYPE_ECC        2u
#define RPK_KEY_HEADER(type, cls) ((uint64_t)(type) | ((uint64_t)(cls) << 8))
#define RPK_KEY_RSA_WORDS(l)    (44u * (l) + 2u)
#define RPK_KEY_ECC_WORDS(c)    ((c) == 3u ? 10u : ((c) == 2u ? 7u : 5u))

/* ring pages */
#define RPK_RING(r)             (0x100u + 0x100u * (r))
#define RPK_RING_BASE_LO        0x00u
#define RPK_RING_BASE_HI        0x04u
#define RPK_RING_SIZE           0x08u
#define RPK_RING_DOORBELL       0x0Cu
#define RPK_RING_HEAD           0x10u
#define RPK_RING_TAIL           0x14u
#define RPK_RING_WIN_BASE_LO    0x18u
#define RPK_RING_WIN_BASE_HI    0x1Cu
#define RPK_RING_WIN_LIMIT_LO   0x20u
#define RPK_RING_WIN_LIMIT_HI   0x24u
#define RPK_RING_WEIGHT         0x28u
#define RPK_RING_CTRL           0x2Cu
#define RPK_RING_STATUS         0x30u
#define RPK_RING_IRQ_STATUS     0x34u
#define RPK_RING_IRQ_ENABLE     0x38u

#define RPK_RING_CTRL_ENABLE    (1u << 0)
#define RPK_RING_CTRL_ABORT     (1u << 1)
#define RPK_RING_STATUS_ENABLED (1u << 0)
#define RPK_RING_STATUS_BUSY    (1u << 1)
#define RPK_RING_STATUS_ABORTING (1u << 2)
#define RPK_RING_STATUS_PENDING(v) (((v) >> 16) & 0xFFFFu)
#define RPK_IRQ_DONE            (1u << 0)
#define RPK_IRQ_ERROR           (1u << 1)

#define RPK_RING_SIZE_MIN       1u
#define RPK_RING_SIZE_MAX       10u
#define RPK_WEIGHT_MAX          16u
#define RPK_WINDOW_ALIGN        4096u

/* opcodes */
#define RPK_OP_RSA_PUBLIC       0x01u
#define RPK_OP_RSA_PRIVATE_CRT  0x02u
#define RPK_OP_DH_MODEXP        0x03u
#define RPK_OP_ECDSA_SIGN       0x10u
#define RPK_OP_ECDSA_VERIFY     0x11u
#define RPK_OP_ECDH             0x12u
#define RPK_OP_X25519           0x13u

/* curves */
#define RPK_CURVE_P256          1u
#define RPK_CURVE_P384          2u
#define RPK_CURVE_P521          3u
#define RPK_CURVE_X25519        4u

/* descriptor flags */
#define RPK_FLAG_KEY_INLINE     (1u << 0)
#define RPK_FLAG_IRQ            (1u << 1)

/* error codes */
#define RPK_ERR_OK              0x00u
#define RPK_ERR_BAD_OPCODE      0x01u
#define RPK_ERR_BAD_CLASS       0x02u
#define RPK_ERR_BAD_FLAGS       0x03u
#define RPK_ERR_BAD_POINTER     0x04u
#define RPK_ERR_DESC_BUS        0x05u
#define RPK_ERR_READ_BUS        0x06u
#define RPK_ERR_WRITE_BUS       0x07u
#define RPK_ERR_BAD_MODULUS     0x08u
#define RPK_ERR_BAD_OPERAND     0x09u
#define RPK_ERR_BAD_EXPONENT    0x0Au
#define RPK_ERR_BAD_POINT       0x0Bu
#define RPK_ERR_BAD_SCALAR      0x0Cu
#define RPK_ERR_BAD_SIGNATURE   0x0Du
#define RPK_ERR_KEY_SLOT        0x0Eu
#define RPK_ERR_CHECK_FAILED    0x0Fu
#define RPK_ERR_ENTROPY_STALL   0x10u
#define RPK_ERR_ENTROPY_FAIL    0x11u
#define RPK_ERR_ABORTED         0x12u
#define RPK_ERR_FAULT           0x13u
#define RPK_ERR_INTEGRITY       0x14u
#define RPK_ERR_UNSUPPORTED     0x15u
#define RPK_ERR_CPL_BUS         0x16u
#define RPK_ERR_BAD_NONCE       0x17u
#define RPK_ERR_COUNT           0x18u

/* descriptor, 64 bytes, little-endian fields */
struct rpk_desc {
    uint8_t  opcode;
    uint8_t  cls;
    uint8_t  flags;
    uint8_t  slot;
    uint32_t tag;
    uint64_t key_ptr;
    uint64_t src0;
    uint64_t src1;
    uint64_t src2;
    uint64_t dst;
    uint8_t  completion[16];
};

/* completion record, written by the engine into rpk_desc.completion */
struct rpk_completion {
    uint8_t  done;
    uint8_t  error;
    uint16_t seq;
    uint32_t tag;
    uint64_t reserved;
};

#define RPK_DESC_BYTES          64u
#define RPK_COMPLETION_OFFSET   48u

#endif
