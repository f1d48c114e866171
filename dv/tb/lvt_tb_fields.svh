  // PROTOCOL FIELDS
  // Comparator targets for LIN, CAN and I2C, weighted toward data fields.
  function automatic field_id_e proto_field(proto_e proto, int unsigned roll);
    case (proto)
      PROTO_CAN: begin
        if (roll < 30) return CAN_ID;
        if (roll < 60) return CAN_DATA;
        if (roll < 66) return CAN_DLC;
        if (roll < 70) return CAN_RTR;
        if (roll < 73) return CAN_IDE;
        if (roll < 75) return CAN_SRR;
        if (roll < 77) return CAN_SOF;
        if (roll < 80) return CAN_CRC;
        if (roll < 83) return CAN_ACK;
        if (roll < 85) return CAN_EOF;
        if (roll < 89) return CAN_STUFF_ERR;
        if (roll < 93) return CAN_CRC_ERR;
        if (roll < 97) return CAN_FORM_ERR;
        return CAN_ACK_ERR;
      end
      PROTO_LIN: begin
        if (roll < 15) return LIN_PID;
        if (roll < 55) return LIN_DATA;
        if (roll < 62) return LIN_SYNC;
        if (roll < 70) return LIN_CHECKSUM;
        if (roll < 76) return LIN_BREAK;
        if (roll < 82) return LIN_SYNC_ERR;
        if (roll < 88) return LIN_PARITY_ERR;
        if (roll < 94) return LIN_CHECKSUM_ERR;
        return LIN_FRAME_ERR;
      end
      default: begin
        if (roll < 30) return I2C_ADDR;
        if (roll < 60) return I2C_DATA;
        if (roll < 66) return I2C_RW;
        if (roll < 74) return I2C_ACK;
        if (roll < 80) return I2C_START;
        if (roll < 86) return I2C_RESTART;
        if (roll < 92) return I2C_STOP;
        return BITRATE_ERR;
      end
    endcase
  endfunction

  // Width of the value a comparator sees, by the format bit where it counts
  function automatic int unsigned proto_field_width(field_id_e field, bit format);
    case (field)
      CAN_ID: return format ? 29 : 11;
      I2C_ADDR: return format ? 10 : 7;
      CAN_DLC: return 4;
      CAN_CRC: return 15;
      CAN_EOF: return 7;
      CAN_DATA, LIN_SYNC, LIN_PID, LIN_DATA, LIN_CHECKSUM, I2C_DATA: return 8;
      default: return 1;
    endcase
  endfunction

  function automatic bit has_format(field_id_e field);
    return field == CAN_ID || field == I2C_ADDR;
  endfunction

  function automatic bit counted_field(field_id_e field);
    return field inside {CAN_DATA, LIN_DATA, I2C_DATA, I2C_ACK, SPI_WORD};
  endfunction
